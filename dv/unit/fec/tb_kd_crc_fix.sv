// Unit testbench of the CRC correction term, joined with the receive CRC into a flit verdict.
module tb_kd_crc_fix;
  import kd_pkg::*;

  localparam int unsigned MAX_FLITS = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RESET_AT_STATUS = 333;  // this status is cut by a reset of the term pipeline
  localparam int unsigned STATUS_W = 360;
  localparam int unsigned MULTI_LATENCY_MAX = 6;  // status to term, two passes

  logic clk = 1'b0;
  logic rx_rst_n;
  logic fix_rst_n;
  logic raw_valid;
  kd_beat_t raw_beat;
  logic [BEAT_IDX_W-1:0] raw_idx;
  kd_fec_e raw_fec;
  logic crc_valid;
  logic [31:0] crc_calc;
  logic [31:0] crc_rcvd;
  kd_fec_e crc_fec;
  logic status_valid;
  kd_dec_status_t status;
  logic fix_valid;
  logic [31:0] fix_delta;
  logic [RX_SLOT_W-1:0] fix_slot;

  kd_beat_t raw_mem[4*MAX_FLITS];
  logic [11:0] ctl_mem[MAX_FLITS];
  logic [67:0] crc_mem[MAX_FLITS];
  logic [STATUS_W-1:0] status_mem[MAX_FLITS];

  typedef struct {
    int flit;
    longint cycle;
  } exp_t;

  exp_t fix_q[$];
  logic [31:0] calc_seen[MAX_FLITS];
  logic [31:0] rcvd_seen[MAX_FLITS];
  logic [31:0] delta_seen[MAX_FLITS];
  bit delta_done[MAX_FLITS];
  int crc_count = 0;
  longint cycle = 0;
  int errors = 0;
  int fix_checked = 0;
  int dropped = 1;  // statuses cut by the reset
  int max_multi_latency = 0;
  int max_queue = 0;
  logic fix_idle;
  logic fix_rst_seen_r = 1'b1;
  bit raw_done = 1'b0;
  bit status_done = 1'b0;

  kd_crc_rx u_crc_rx (
      .i_clk     (clk),
      .i_rst_n   (rx_rst_n),
      .i_valid   (raw_valid),
      .i_beat    (raw_beat),
      .i_beat_idx(raw_idx),
      .i_fec     (raw_fec),
      .o_valid   (crc_valid),
      .o_crc_calc(crc_calc),
      .o_crc_rcvd(crc_rcvd),
      .o_fec     (crc_fec)
  );

  kd_crc_fix dut (
      .i_clk       (clk),
      .i_rst_n     (fix_rst_n),
      .i_valid     (status_valid),
      .i_status    (status),
      .o_valid     (fix_valid),
      .o_delta     (fix_delta),
      .o_slot      (fix_slot),
      .o_next_valid(),
      .o_next_slot (),
      .o_idle      (fix_idle)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // CHECKERS
  // Stimulus changes on the falling edge; the DUTs and these checkers sample on the rising edge.
  always @(posedge clk) begin
    if (rx_rst_n && crc_valid) begin
      if (crc_count >= MAX_FLITS) begin
        $display("ERROR: too many CRC results");
        errors++;
      end else begin
        calc_seen[crc_count] <= crc_calc;
        rcvd_seen[crc_count] <= crc_rcvd;
        if (crc_calc !== crc_mem[crc_count][67:36] || crc_rcvd !== crc_mem[crc_count][35:4]) begin
          $display("ERROR: flit %0d raw CRC differs from zlib", crc_count);
          errors++;
        end
        if (crc_fec !== kd_fec_e'(ctl_mem[crc_count][11:8])) begin
          $display("ERROR: flit %0d mode", crc_count);
          errors++;
        end
      end
      crc_count <= crc_count + 1;
    end
  end

  always @(posedge clk) begin
    fix_rst_seen_r <= !fix_rst_n;
    // Flops hold their random initial state until the first edge
    if (cycle == 0) begin
    end else if (fix_rst_seen_r) begin
      if (fix_valid) begin
        $display("ERROR: term valid during reset or in the first cycle after it");
        errors++;
      end
    end else begin
      // Idle exactly when no status sampled before this edge still owes its term
      int owed;
      owed = 0;
      foreach (fix_q[k]) if (fix_q[k].cycle < cycle) owed++;
      if (fix_idle !== (owed == 0)) begin
        $display("ERROR: idle %0d with %0d terms owed at cycle %0d", fix_idle, owed, cycle);
        errors++;
      end
    end
    if (!fix_rst_seen_r && cycle > 0 && fix_valid) begin
      int found;
      found = -1;
      foreach (fix_q[k]) if (found < 0 && status_mem[fix_q[k].flit][359:356] == fix_slot) found = k;
      if (found < 0) begin
        $display("ERROR: unexpected term for slot %0d at cycle %0d", fix_slot, cycle);
        errors++;
      end else begin
        exp_t e;
        logic [31:0] exp_delta;
        longint latency;
        e = fix_q[found];
        fix_q.delete(found);
        exp_delta = status_mem[e.flit][31:0];
        latency   = cycle - e.cycle;
        if (one_pass(e.flit)) begin
          if (latency != 2) begin
            $display("ERROR: status %0d needs one pass, term latency %0d", e.flit, latency);
            errors++;
          end
        end else begin
          if (latency > max_multi_latency) max_multi_latency = int'(latency);
          if (latency > MULTI_LATENCY_MAX) begin
            $display("ERROR: status %0d term latency %0d", e.flit, latency);
            errors++;
          end
        end
        if (fix_delta !== exp_delta) begin
          $display("ERROR: status %0d delta %08x exp %08x slot %0d", e.flit, fix_delta, exp_delta,
                   fix_slot);
          errors++;
        end
        delta_seen[e.flit] = fix_delta;
        delta_done[e.flit] = 1'b1;
        fix_checked++;
      end
    end
    if (fix_rst_n && !fix_rst_seen_r && (dut.queue_count > max_queue))
      max_queue = int'(dut.queue_count);
    if (!fix_rst_n) begin
      while (fix_q.size() != 0) begin
        delta_done[fix_q[$].flit] = 1'b1;
        delta_seen[fix_q[$].flit] = status_mem[fix_q[$].flit][31:0];
        void'(fix_q.pop_back());
        dropped++;
      end
    end
  end

  // RAW FLITS
  task automatic raw_idle();
    raw_valid <= 1'b0;
    raw_beat  <= {16{$urandom()}};
    raw_idx   <= BEAT_IDX_W'($urandom());
    raw_fec   <= kd_fec_e'($urandom_range(0, 2));
    @(negedge clk);
  endtask

  task automatic drive_raw(int count);
    for (int f = 0; f < count; f++) begin
      kd_fec_e fec;
      fec = kd_fec_e'(ctl_mem[f][11:8]);
      for (int k = 0; k < FLIT_BEATS; k++) begin
        raw_valid <= 1'b1;
        raw_beat  <= raw_mem[4*f+k];
        raw_idx   <= BEAT_IDX_W'(k);
        raw_fec   <= (k == 0) ? fec : kd_fec_e'($urandom_range(0, 2));
        @(negedge clk);
        if (ctl_mem[f][4]) raw_idle();
      end
      repeat (int'(ctl_mem[f][3:0])) raw_idle();
    end
    repeat (4) raw_idle();
    raw_done = 1'b1;
  endtask

  // DECODER STATUSES
  function automatic kd_dec_status_t unpack_status(logic [STATUS_W-1:0] line);
    kd_dec_status_t s;
    s = kd_dec_status_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    s.slot = line[359:356];
    s.fec = kd_fec_e'(line[353:352]);
    for (int e = 0; e < MAX_ERRS; e++) begin
      s.errs[e].valid = line[332-20*e+16];
      s.errs[e].pos   = line[332-20*e+8+:8];
      s.errs[e].value = line[332-20*e+:8];
    end
    return s;
  endfunction

  task automatic status_idle();
    status_valid <= 1'b0;
    status <= unpack_status(status_mem[$urandom_range(0, 3)]);
    @(negedge clk);
  endtask

  // Statuses follow the decoder: one flit per four cycles or more, and a status 2 (no FEC), 5 (fast
  // path) or 16 cycles (slow path) after the last beat, at most one per cycle. A status that needs
  // two passes comes from the slow path. Runs of back-to-back flits put single-pass statuses right
  // behind statuses that need two passes.
  function automatic bit one_pass(int n);
    logic [1:0] need;
    int span;
    span = (status_mem[n][353:352] == 2'd2) ? 220 : ((status_mem[n][353:352] == 2'd1) ? 236 : 252);
    need = '0;
    for (int e = 0; e < MAX_ERRS; e++) begin
      if (status_mem[n][332-20*e+16] && int'(status_mem[n][332-20*e+8+:8]) < span)
        need[(e%8)/4] = 1'b1;
    end
    return need != 2'b11;
  endfunction

  task automatic drive_status(int count);
    longint due[MAX_FLITS];
    bit taken[longint];
    longint last_beat;
    longint t;
    int order[$];
    last_beat = cycle + 8;
    for (int n = 0; n < count; n++) begin
      last_beat += 4;
      if (n % 200 >= 100 && $urandom_range(0, 3) == 0) last_beat += $urandom_range(1, 6);
      if (!one_pass(n)) t = last_beat + 16;
      else begin
        case ($urandom_range(
            0, 3
        ))
          0: t = last_beat + 2;
          3: t = last_beat + 16;
          default: t = last_beat + 5;
        endcase
      end
      while (taken.exists(t)) t++;
      taken[t] = 1'b1;
      due[n]   = t;
      order.push_back(n);
    end
    order.sort() with (due[item]);
    foreach (order[k]) begin
      int   n;
      exp_t e;
      n = order[k];
      while (cycle < due[n]) status_idle();
      status_valid <= 1'b1;
      status <= unpack_status(status_mem[n]);
      // The reset drops this status and every term not out by the edge that samples it
      if (n == RESET_AT_STATUS) begin
        fix_rst_n <= 1'b0;
        @(negedge clk);
        status_idle();
        fix_rst_n <= 1'b1;
        delta_done[n] = 1'b1;
        delta_seen[n] = status_mem[n][31:0];
        continue;
      end
      e.flit  = n;
      e.cycle = cycle;
      fix_q.push_back(e);
      @(negedge clk);
    end
    repeat (4) status_idle();
    while (fix_q.size() > 0 && cycle < WATCHDOG_CYCLES) status_idle();
    status_done = 1'b1;
  endtask

  initial begin
    string vec_dir;
    int fd;
    int count;
    int passes;
    int fails;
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
    $readmemh({vec_dir, "/rx_status.hex"}, status_mem, 0, count - 1);

    rx_rst_n = 1'b0;
    fix_rst_n = 1'b0;
    raw_valid = 1'b0;
    raw_beat = '0;
    raw_idx = '0;
    raw_fec = FEC_OFF;
    status_valid = 1'b0;
    status = '0;
    repeat (5) @(negedge clk);
    rx_rst_n  <= 1'b1;
    fix_rst_n <= 1'b1;

    fork
      drive_raw(count);
      drive_status(count);
    join

    // Flit verdicts: raw CRC from the receive CRC, term from the correction pipeline
    passes = 0;
    fails  = 0;
    if (crc_count != count || fix_checked != count - dropped) begin
      $display("ERROR: %0d CRC results, %0d terms for %0d flits", crc_count, fix_checked, count);
      errors++;
    end else begin
      for (int n = 0; n < count; n++) begin
        bit pass;
        pass = ((calc_seen[n] ^ rcvd_seen[n] ^ delta_seen[n]) == 0);
        if (!delta_done[n] || pass !== crc_mem[n][0]) begin
          $display("ERROR: flit %0d verdict %0d, model %0d", n, pass, crc_mem[n][0]);
          errors++;
        end
        if (pass) passes++;
        else fails++;
      end
    end
    if (passes == 0 || fails == 0) begin
      $display("ERROR: verdicts not mixed (%0d pass, %0d fail)", passes, fails);
      errors++;
    end
    $display(
        "RESULT fec_crc_fix: term latency 2 cycles for one pass, at most %0d otherwise; queue %0d",
        max_multi_latency, max_queue);
    if (errors == 0) begin
      $display("TEST PASSED: %0d terms checked, verdicts %0d pass %0d fail", fix_checked, passes,
               fails);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
