// Unit testbench of the transmit CRC and RS encoder against zlib and reedsolo vectors.
module tb_kd_tx_fec;
  import kd_pkg::*;

  localparam int unsigned MAX_FLITS = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RESET_AT_FLIT = 300;  // a reset cuts this flit after two beats

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  kd_beat_t in_beat;
  logic [BEAT_IDX_W-1:0] in_idx;
  kd_fec_e in_fec;
  logic out_valid;
  kd_beat_t out_beat;
  logic [BEAT_IDX_W-1:0] out_idx;
  kd_fec_e out_fec;

  kd_beat_t in_mem[4*MAX_FLITS];
  kd_beat_t exp_mem[4*MAX_FLITS];
  logic [11:0] ctl_mem[MAX_FLITS];

  typedef struct {
    kd_beat_t beat;
    logic [BEAT_IDX_W-1:0] idx;
    kd_fec_e fec;
    longint cycle;
    int flit;
  } exp_t;

  exp_t expect_q[$];
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int flits = 0;
  logic rst_seen_r = 1'b1;  // reset as sampled at the last edge

  kd_tx_fec dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(in_valid),
      .i_beat      (in_beat),
      .i_beat_idx  (in_idx),
      .i_fec       (in_fec),
      .o_beat_valid(out_valid),
      .o_beat      (out_beat),
      .o_beat_idx  (out_idx),
      .o_fec       (out_fec)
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
        $display("ERROR: output valid during reset or in the first cycle after it");
        errors++;
      end
    end else if (out_valid) begin
      if (expect_q.size() == 0) begin
        $display("ERROR: unexpected output beat at cycle %0d", cycle);
        errors++;
      end else begin
        exp_t e;
        e = expect_q.pop_front();
        if (cycle != e.cycle + 1) begin
          $display("ERROR: flit %0d beat %0d latency %0d", e.flit, e.idx, cycle - e.cycle);
          errors++;
        end
        if (out_beat !== e.beat || out_idx !== e.idx || out_fec !== e.fec) begin
          $display("ERROR: flit %0d beat %0d mode %0d mismatch", e.flit, e.idx, e.fec);
          for (int w = 0; w < BEAT_WORDS; w++) begin
            if (out_beat[32*w+:32] !== e.beat[32*w+:32]) begin
              $display("  word %0d got %08x exp %08x", 16 * e.idx + w, out_beat[32*w+:32],
                       e.beat[32*w+:32]);
            end
          end
          errors++;
        end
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
    in_beat  <= in_mem[4*f+k];
    in_idx   <= BEAT_IDX_W'(k);
    // Only beat 0 carries the mode; the other beats see junk
    in_fec   <= (k == 0) ? fec : kd_fec_e'($urandom_range(0, 2));
    if (expect_out) begin
      e.beat  = exp_mem[4*f+k];
      e.idx   = BEAT_IDX_W'(k);
      e.fec   = fec;
      e.cycle = cycle;
      e.flit  = f;
      expect_q.push_back(e);
    end
    @(negedge clk);
  endtask

  initial begin
    string vec_dir;
    int fd;
    int count;
    if (!$value$plusargs("vecdir=%s", vec_dir)) vec_dir = ".";
    fd = $fopen({vec_dir, "/tx_count.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no vectors in %s", vec_dir);
      $fatal(1);
    end
    if ($fscanf(fd, "%d", count) != 1 || count <= 0 || count > MAX_FLITS) begin
      $display("TEST FAILED: bad flit count");
      $fatal(1);
    end
    $fclose(fd);
    flits = count;
    $readmemh({vec_dir, "/tx_in.hex"}, in_mem, 0, 4 * count - 1);
    $readmemh({vec_dir, "/tx_exp.hex"}, exp_mem, 0, 4 * count - 1);
    $readmemh({vec_dir, "/tx_ctl.hex"}, ctl_mem, 0, count - 1);

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    in_idx = '0;
    in_fec = FEC_OFF;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;

    for (int f = 0; f < count; f++) begin
      kd_fec_e fec;
      bit spaced;
      int gap;
      fec = kd_fec_e'(ctl_mem[f][11:8]);
      spaced = ctl_mem[f][4];
      gap = int'(ctl_mem[f][3:0]);

      // Reset in mid-flit, then beat 0 of the next flit in the first cycle after it
      if (f == RESET_AT_FLIT) begin
        drive_beat(f, 0, fec, 1'b1);
        drive_beat(f, 1, fec, 1'b1);
        idle_cycle();
        rst_n <= 1'b0;
        idle_cycle();
        idle_cycle();
        idle_cycle();
        rst_n <= 1'b1;
        continue;
      end

      for (int k = 0; k < FLIT_BEATS; k++) begin
        drive_beat(f, k, fec, 1'b1);
        if (spaced) idle_cycle();
      end
      repeat (gap) idle_cycle();
    end
    repeat (4) idle_cycle();

    if (expect_q.size() != 0) begin
      $display("ERROR: %0d beats never left", expect_q.size());
      errors++;
    end
    if (checked != 4 * count - ((count > RESET_AT_FLIT) ? 2 : 0)) begin
      $display("ERROR: checked %0d beats", checked);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d flits, %0d beats checked", count, checked);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
