// Unit testbench of the receive CRC on raw flits with errors, against zlib.
module tb_kd_crc_rx;
  import kd_pkg::*;

  localparam int unsigned MAX_FLITS = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RESET_AT_FLIT = 250;  // a reset cuts this flit after three beats
  localparam int unsigned CUT_AT_FLIT = 100;  // this flit loses its last beat and is never finished

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  kd_beat_t in_beat;
  logic [BEAT_IDX_W-1:0] in_idx;
  kd_fec_e in_fec;
  logic out_valid;
  logic [31:0] out_calc;
  logic [31:0] out_rcvd;
  kd_fec_e out_fec;

  kd_beat_t raw_mem[4*MAX_FLITS];
  logic [11:0] ctl_mem[MAX_FLITS];
  logic [67:0] crc_mem[MAX_FLITS];

  typedef struct {
    int flit;
    longint cycle;
    kd_fec_e fec;
  } exp_t;

  exp_t expect_q[$];
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int fails_seen = 0;
  logic rst_seen_r = 1'b1;

  kd_crc_rx dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .i_beat    (in_beat),
      .i_beat_idx(in_idx),
      .i_fec     (in_fec),
      .o_valid   (out_valid),
      .o_crc_calc(out_calc),
      .o_crc_rcvd(out_rcvd),
      .o_fec     (out_fec)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // CHECKER
  // Stimulus changes on the falling edge; the DUT and this checker sample on the rising edge.
  always @(posedge clk) begin
    rst_seen_r <= !rst_n;
    // Flops hold their random initial state until the first edge
    if (cycle == 0) begin
    end else if (rst_seen_r) begin
      if (out_valid) begin
        $display("ERROR: result valid during reset or in the first cycle after it");
        errors++;
      end
    end else if (out_valid) begin
      if (expect_q.size() == 0) begin
        $display("ERROR: unexpected result at cycle %0d", cycle);
        errors++;
      end else begin
        exp_t e;
        logic [31:0] calc;
        logic [31:0] rcvd;
        e = expect_q.pop_front();
        calc = crc_mem[e.flit][67:36];
        rcvd = crc_mem[e.flit][35:4];
        if (cycle - e.cycle > 2) begin
          $display("ERROR: flit %0d result %0d cycles after its last beat", e.flit,
                   cycle - e.cycle);
          errors++;
        end
        if (out_calc !== calc || out_rcvd !== rcvd || out_fec !== e.fec) begin
          $display("ERROR: flit %0d mode %0d calc %08x exp %08x rcvd %08x exp %08x", e.flit, e.fec,
                   out_calc, calc, out_rcvd, rcvd);
          errors++;
        end
        if (calc != rcvd) fails_seen++;
        checked++;
      end
    end
  end

  task automatic idle_cycle();
    in_valid <= 1'b0;
    in_beat  <= {16{$urandom()}};
    in_idx   <= BEAT_IDX_W'($urandom());
    in_fec   <= kd_fec_e'($urandom_range(0, 2));
    @(negedge clk);
  endtask

  task automatic drive_beat(int f, int k, kd_fec_e fec, bit expect_out);
    exp_t e;
    in_valid <= 1'b1;
    in_beat  <= raw_mem[4*f+k];
    in_idx   <= BEAT_IDX_W'(k);
    in_fec   <= (k == 0) ? fec : kd_fec_e'($urandom_range(0, 2));
    if (expect_out && k == FLIT_BEATS - 1) begin
      e.flit  = f;
      e.cycle = cycle;
      e.fec   = fec;
      expect_q.push_back(e);
    end
    @(negedge clk);
  endtask

  initial begin
    string vec_dir;
    int fd;
    int count;
    int expected;
    if (!$value$plusargs("vecdir=%s", vec_dir)) vec_dir = ".";
    fd = $fopen({vec_dir, "/rx_count.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no vectors in %s", vec_dir);
      $fatal(1);
    end
    if ($fscanf(fd, "%d", count) != 1 || count <= 0 || count > MAX_FLITS) begin
      $display("TEST FAILED: bad flit count");
      $fatal(1);
    end
    $fclose(fd);
    $readmemh({vec_dir, "/rx_raw.hex"}, raw_mem, 0, 4 * count - 1);
    $readmemh({vec_dir, "/rx_ctl.hex"}, ctl_mem, 0, count - 1);
    $readmemh({vec_dir, "/rx_crc.hex"}, crc_mem, 0, count - 1);

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    in_idx = '0;
    in_fec = FEC_OFF;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    expected = 0;

    for (int f = 0; f < count; f++) begin
      kd_fec_e fec;
      bit spaced;
      int gap;
      fec = kd_fec_e'(ctl_mem[f][11:8]);
      spaced = ctl_mem[f][4];
      gap = int'(ctl_mem[f][3:0]);

      if (f == RESET_AT_FLIT) begin
        for (int k = 0; k < FLIT_BEATS - 1; k++) drive_beat(f, k, fec, 1'b0);
        rst_n <= 1'b0;
        idle_cycle();
        idle_cycle();
        rst_n <= 1'b1;
        continue;
      end

      // A flit cut short by the lane layer: the next beat 0 starts over
      if (f == CUT_AT_FLIT) begin
        for (int k = 0; k < FLIT_BEATS - 1; k++) drive_beat(f, k, fec, 1'b0);
        continue;
      end

      for (int k = 0; k < FLIT_BEATS; k++) begin
        drive_beat(f, k, fec, 1'b1);
        if (spaced) idle_cycle();
      end
      expected++;
      repeat (gap) idle_cycle();
    end
    repeat (4) idle_cycle();

    if (expect_q.size() != 0) begin
      $display("ERROR: %0d results never came", expect_q.size());
      errors++;
    end
    if (checked != expected || fails_seen == 0) begin
      $display("ERROR: checked %0d of %0d flits, %0d failing", checked, expected, fails_seen);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d flits checked, %0d with a failing raw CRC", checked, fails_seen);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
