// Self-checking testbench of the receive Reed-Solomon decoder on generated flit vectors.
module tb_rs_dec;
  import kd_pkg::*;

  localparam int unsigned MAX_FLITS = 8192;
  localparam int unsigned FLIT_W = FLIT_BYTES * 8;
  localparam int unsigned FAST_LIMIT = 5;  // last beat to status, at most two errors per codeword
  localparam int unsigned SLOW_LIMIT = 18;  // any correctable pattern
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned FIRST_BEAT_WAIT = 2;  // status to the first beat out
  localparam int unsigned TWO_PASS_WAIT = 4;  // the same when the CRC term takes two passes
  // Last beat in to last beat out of a flit that nothing holds back: 25 on the slow path, 10 on the fast
  localparam int unsigned BEAT_LIMIT = SLOW_LIMIT + TWO_PASS_WAIT + FLIT_BEATS - 1;
  localparam int unsigned FAST_BEAT = FAST_LIMIT + FIRST_BEAT_WAIT + FLIT_BEATS - 1;
  localparam int unsigned LAG_LIMIT = BEAT_LIMIT - FAST_BEAT;
  localparam int unsigned TERM_LIMIT = 4;  // status to CRC term
  localparam int unsigned TERM_BINS = 16;
  // Catch-up after a slow flit. A flit at x8 gives back 4 cycles and a short flit at x16 gives back 3,
  // so the lag of 15 is gone after 4 flits at x8, and at x16 after 5 short flits plus the flit checked,
  // which can be short itself.
  localparam int unsigned X8_GIVE_BACK = 4;
  localparam int unsigned SHORT_GIVE_BACK = FLIT_BEATS - 1;
  localparam int unsigned CATCH_X8_FLITS = (LAG_LIMIT + X8_GIVE_BACK - 1) / X8_GIVE_BACK;
  localparam int unsigned CATCH_IDLE_FLITS = (LAG_LIMIT + SHORT_GIVE_BACK - 1) / SHORT_GIVE_BACK + 1;
  localparam int unsigned LONG_RUN = 12;  // flits after a slow one that make a long run
  localparam int NO_SLOW = -1;

  // VECTORS
  typedef struct {
    kd_fec_e fec;
    kd_width_e width;
    logic [7:0] flit_num;
    kd_ll_meta_t ll;
    int flush_after;
    bit unc;
    int count;
    bit beat0;
    logic [DATA_LANES-1:0] lanes;
    bit fast;
    bit correctable;
    bit mis;
    logic [FLIT_W-1:0] raw;
    logic [FLIT_W-1:0] corr;
    logic [7:0] err_pos[MAX_ERRS];
    logic [7:0] err_val[MAX_ERRS];
  } vec_t;

  vec_t vecs[MAX_FLITS];
  int num_vecs;

  task automatic load_vectors(string path);
    int fd;
    int code;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    num_vecs = 0;
    forever begin
      int fec, width, emitted, flush, unc, beat0, fast, corr, mis;
      logic [7:0] num, lltag;
      logic [ 3:0] llidx;
      logic [15:0] lanes;
      code = $fscanf(fd, " %s", tag);
      if (code != 1) $fatal(1, "TEST FAILED: vector file ends without X");
      if (tag == "X") break;
      if (tag != "F") $fatal(1, "TEST FAILED: unexpected record %s", tag);
      if (num_vecs >= MAX_FLITS) $fatal(1, "TEST FAILED: too many vectors");
      code = $fscanf(
          fd,
          " %d %d %h %d %h %h %h %d %d %d %h %d %d %d",
          fec,
          width,
          num,
          emitted,
          lltag,
          llidx,
          flush,
          unc,
          vecs[num_vecs].count,
          beat0,
          lanes,
          fast,
          corr,
          mis
      );
      if (code != 14) $fatal(1, "TEST FAILED: bad flit record %0d", num_vecs);
      vecs[num_vecs].fec = kd_fec_e'(fec);
      vecs[num_vecs].width = kd_width_e'(width);
      vecs[num_vecs].flit_num = num;
      vecs[num_vecs].ll = '{emitted: 1'(emitted), tag: lltag, index: llidx};
      vecs[num_vecs].flush_after = (flush == 15) ? -1 : flush;
      vecs[num_vecs].unc = 1'(unc);
      vecs[num_vecs].beat0 = 1'(beat0);
      vecs[num_vecs].lanes = lanes;
      vecs[num_vecs].fast = 1'(fast);
      vecs[num_vecs].correctable = 1'(corr);
      vecs[num_vecs].mis = 1'(mis);
      code = $fscanf(fd, " R %h", vecs[num_vecs].raw);
      if (code != 1) $fatal(1, "TEST FAILED: bad raw record %0d", num_vecs);
      code = $fscanf(fd, " C %h", vecs[num_vecs].corr);
      if (code != 1) $fatal(1, "TEST FAILED: bad corrected record %0d", num_vecs);
      code = $fscanf(fd, " %s", tag);
      if (code != 1 || tag != "E") $fatal(1, "TEST FAILED: bad error record %0d", num_vecs);
      for (int e = 0; e < vecs[num_vecs].count; e++) begin
        code = $fscanf(fd, " %h %h", vecs[num_vecs].err_pos[e], vecs[num_vecs].err_val[e]);
        if (code != 2) $fatal(1, "TEST FAILED: bad error entry %0d", num_vecs);
      end
      num_vecs++;
    end
    $fclose(fd);
  endtask

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic beat_valid = 1'b0;
  kd_beat_t beat = '0;
  logic [BEAT_IDX_W-1:0] beat_idx = '0;
  kd_fec_e fec = FEC_OFF;
  kd_width_e width = WIDTH_X16;
  logic [7:0] flit_num = '0;
  kd_ll_meta_t ll_meta = '0;
  logic status_valid;
  kd_dec_status_t status;
  logic out_valid;
  kd_beat_t out_beat;
  logic [BEAT_IDX_W-1:0] out_idx;
  logic [RX_SLOT_W-1:0] out_slot;
  logic out_last;
  logic idle;

  kd_rs_dec u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_beat_valid  (beat_valid),
      .i_beat        (beat),
      .i_beat_idx    (beat_idx),
      .i_fec         (fec),
      .i_width       (width),
      .i_flit_num    (flit_num),
      .i_ll_meta     (ll_meta),
      .o_status_valid(status_valid),
      .o_status      (status),
      .o_beat_valid  (out_valid),
      .o_beat        (out_beat),
      .o_beat_idx    (out_idx),
      .o_beat_slot   (out_slot),
      .o_beat_last   (out_last),
      .o_idle        (idle)
  );

  // CRC term of the receive path, fed by the decoder's own statuses
  logic term_valid;
  logic [31:0] term_delta;
  logic [RX_SLOT_W-1:0] term_slot;
  logic term_idle;

  kd_crc_fix u_crc_fix (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (status_valid),
      .i_status    (status),
      .o_valid     (term_valid),
      .o_delta     (term_delta),
      .o_slot      (term_slot),
      .o_next_valid(),
      .o_next_slot (),
      .o_idle      (term_idle)
  );

  always #1 clk = ~clk;

  // A cycle runs from one rising edge to the next; the driver changes inputs and the
  // monitor samples on the falling edge in between.
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // SCOREBOARD STATE
  int last_beat_cycle[MAX_FLITS];
  int status_cycle[MAX_FLITS];
  int exp_slot[MAX_FLITS];
  bit expect_out[MAX_FLITS];  // committed to the decoder and not cut by a reset
  int order[$];  // flit indices in output order
  int errors = 0;
  int statuses = 0;
  int beats_out = 0;
  int miscorrections = 0;
  int uncorrectable = 0;
  int corrected_flits = 0;
  int worst_off = 0;
  int worst_fast = 0;
  int worst_slow = 0;
  int worst_unc = 0;
  int worst_beat = 0;
  int slow_flits = 0;
  int first_cycle = 0;
  int last_cycle = 0;
  int out_pos = 0;
  int out_beat_count = 0;
  bit flit_left;  // the last beat of a flit left in this cycle
  int short_flits = 0;
  int short_unc_flits = 0;  // uncorrectable, with the received header of an idle flit
  string test_name;

  // Fast flits after the last slow one: cycles since its last beat in, beats owed since, position
  int slow_gap[MAX_FLITS];
  int beats_since[MAX_FLITS];
  int run_index[MAX_FLITS];
  int run_idle[MAX_FLITS];  // idle flits at x16 since the slow flit
  bit run_x8[MAX_FLITS];  // every flit since the slow one came at x8
  int anchor_of[MAX_FLITS];  // the slow flit itself
  bit caught_up[MAX_FLITS];  // by slow flit: a fast flit after it left at the fast-path figure
  int anchor = NO_SLOW;
  int anchor_cycle = NO_SLOW;
  int anchor_beats = 0;
  int anchor_flits = 0;
  int anchor_idle = 0;
  bit anchor_x8 = 1'b0;
  int worst_catch_x8 = 0;
  int worst_catch_idle = 0;
  int catch_x8_runs = 0;
  int catch_idle_runs = 0;
  int payload_runs = 0;  // long runs at x16 without an idle flit
  int payload_run_lag = 0;
  int worst_lag_back = 0;
  int fast_after_slow = 0;
  int fast_back = 0;

  // CRC terms
  int term_due[1<<RX_SLOT_W];
  bit term_two_pass[1<<RX_SLOT_W];
  int term_hist_single[TERM_BINS];
  int term_hist_double[TERM_BINS];
  int terms = 0;
  int two_pass_terms = 0;
  int worst_term = 0;
  int last_status_cycle = -100;
  int close_to_two_pass = 0;  // a status one or two cycles after a two-pass one, or before it
  int last_two_pass_cycle = -100;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // The receive unit reads nothing past beat 0 of an idle flit without an LL message at x16, so the
  // decoder sends that beat alone. At x8 beat 2 may hold the LL window. The header is the corrected one, or the received one when the flit is
  // uncorrectable.
  function automatic bit is_short(int i);
    kd_hdr_t hdr;
    hdr = vecs[i].unc ? kd_hdr_t'(vecs[i].raw[31:0]) : kd_hdr_t'(vecs[i].corr[31:0]);
    return hdr.ftype == FT_IDLE && !hdr.ll && vecs[i].width == WIDTH_X16;
  endfunction

  function automatic int flit_beats(int i);
    return is_short(i) ? 1 : FLIT_BEATS;
  endfunction

  function automatic int find_flit(logic [7:0] num);
    // The flit numbers wrap at 256, far beyond the decoder's 16 slots
    for (int i = 0; i < num_vecs; i++) begin
      if (expect_out[i] && status_cycle[i] < 0 && vecs[i].flit_num == num) return i;
    end
    return -1;
  endfunction

  task automatic check_status();
    int i;
    int lat;
    bit found[MAX_ERRS];
    int valid_count;
    i = find_flit(status.flit_num);
    if (i < 0) begin
      fail($sformatf("status for unexpected flit number %0d", status.flit_num));
      return;
    end
    status_cycle[i] = cycle;
    statuses++;
    lat = cycle - last_beat_cycle[i];
    if (status.slot != RX_SLOT_W'(exp_slot[i]))
      fail($sformatf("flit %0d slot %0d, expected %0d", i, status.slot, exp_slot[i]));
    if (status.fec != vecs[i].fec) fail($sformatf("flit %0d fec mismatch", i));
    if (status.ll != vecs[i].ll) fail($sformatf("flit %0d LL meta mismatch", i));
    if (status.uncorrectable != vecs[i].unc) begin
      fail($sformatf(
           "flit %0d uncorrectable %0d, expected %0d (fec %0d)",
           i,
           status.uncorrectable,
           vecs[i].unc,
           vecs[i].fec
           ));
    end
    if (status.corrected != (vecs[i].count != 0)) fail($sformatf("flit %0d corrected flag", i));
    if (status.err_count != 5'(vecs[i].count)) begin
      fail($sformatf("flit %0d err_count %0d, expected %0d", i, status.err_count, vecs[i].count));
    end
    if (status.beat0_touched != vecs[i].beat0) fail($sformatf("flit %0d beat0_touched", i));
    if (status.lane_hits != vecs[i].lanes) begin
      fail($sformatf("flit %0d lane_hits %04h, expected %04h", i, status.lane_hits, vecs[i].lanes));
    end
    valid_count = 0;
    for (int e = 0; e < MAX_ERRS; e++) found[e] = 1'b0;
    for (int s = 0; s < MAX_ERRS; s++) begin
      if (status.errs[s].valid) begin
        bit hit;
        hit = 1'b0;
        valid_count++;
        for (int e = 0; e < vecs[i].count; e++) begin
          if (!found[e] && vecs[i].err_pos[e] == status.errs[s].pos && vecs[i].err_val[e] == status.errs[s].value) begin
            found[e] = 1'b1;
            hit = 1'b1;
            break;
          end
        end
        if (!hit)
          fail($sformatf(
               "flit %0d unexpected error entry %0d byte %0d value %02h",
               i,
               s,
               status.errs[s].pos,
               status.errs[s].value
               ));
        if (status.errs[s].pos[0] != ((s >= 8) ? 1'b1 : 1'b0))
          fail($sformatf("flit %0d entry %0d in the wrong codeword half", i, s));
      end
    end
    if (valid_count != vecs[i].count)
      fail($sformatf("flit %0d has %0d error entries, expected %0d", i, valid_count, vecs[i].count
           ));

    // Latency classes
    if (vecs[i].fec == FEC_OFF) begin
      if (lat > worst_off) worst_off = lat;
      if (lat > FAST_LIMIT)
        fail($sformatf("flit %0d without FEC: status after %0d cycles", i, lat));
    end else if (vecs[i].fast) begin
      if (lat > worst_fast) worst_fast = lat;
      if (lat > FAST_LIMIT) fail($sformatf("flit %0d fast path: status after %0d cycles", i, lat));
    end else if (vecs[i].correctable) begin
      slow_flits++;
      if (lat > worst_slow) worst_slow = lat;
      if (lat > SLOW_LIMIT) fail($sformatf("flit %0d slow path: status after %0d cycles", i, lat));
    end else begin
      if (lat > worst_unc) worst_unc = lat;
      if (lat > SLOW_LIMIT) fail($sformatf("flit %0d beyond t: status after %0d cycles", i, lat));
    end
    if (vecs[i].mis) miscorrections++;
    if (status.uncorrectable) uncorrectable++;
    if (status.corrected) corrected_flits++;
  endtask

  task automatic check_beat();
    int i;
    logic [BEAT_W-1:0] want;
    if (out_pos >= order.size()) begin
      fail("beat with no flit expected");
      return;
    end
    i = order[out_pos];
    if (!expect_out[i]) begin
      fail("beat of a flit cut by reset");
      return;
    end
    if (status_cycle[i] < 0 || status_cycle[i] > int'(cycle))
      fail($sformatf("flit %0d beat before its status", i));
    if (out_idx != BEAT_IDX_W'(out_beat_count))
      fail($sformatf("flit %0d beat index %0d, expected %0d", i, out_idx, out_beat_count));
    if (out_slot != RX_SLOT_W'(exp_slot[i])) fail($sformatf("flit %0d beat slot %0d", i, out_slot));
    want = vecs[i].unc ? vecs[i].raw[BEAT_W*out_beat_count+:BEAT_W] : vecs[i].corr[BEAT_W*out_beat_count+:BEAT_W];
    if (out_beat != want) fail($sformatf("flit %0d beat %0d data mismatch", i, out_beat_count));
    if (out_last != (out_beat_count == flit_beats(i) - 1))
      fail($sformatf("flit %0d beat %0d last flag %0d", i, out_beat_count, out_last));
    beats_out++;
    out_beat_count++;
    if (out_beat_count == flit_beats(i)) begin
      int lat;
      lat = cycle - last_beat_cycle[i];
      if (lat > worst_beat) worst_beat = lat;
      if (is_short(i)) short_flits++;
      if (vecs[i].unc && is_short(i)) short_unc_flits++;
      check_catch_up(i, lat);
      out_beat_count = 0;
      out_pos++;
      flit_left = 1'b1;
    end
  endtask

  // CATCH-UP
  // The slow flit leaves by BEAT_LIMIT after its last beat in, and from then on the output owes one
  // cycle per beat. A later fast flit is late by at most what the input has not yet given back.
  task automatic check_catch_up(int i, int lat);
    int fast_figure;
    int bound;
    fast_figure = int'(FAST_BEAT) - FLIT_BEATS + flit_beats(i);
    if (vecs[i].fec != FEC_OFF && !vecs[i].fast) return;
    bound = fast_figure;
    if (slow_gap[i] != NO_SLOW && int'(BEAT_LIMIT) + beats_since[i] - slow_gap[i] > bound)
      bound = int'(BEAT_LIMIT) + beats_since[i] - slow_gap[i];
    if (lat > bound)
      fail($sformatf(
           "flit %0d, %0d flits after a slow one: last beat out after %0d cycles, bound %0d",
           i,
           run_index[i],
           lat,
           bound
           ));
    if (slow_gap[i] == NO_SLOW) return;
    fast_after_slow++;
    if (lat <= fast_figure) fast_back++;
    else if (lat - fast_figure > worst_lag_back) worst_lag_back = lat - fast_figure;
    if (run_x8[i] && run_index[i] >= int'(CATCH_X8_FLITS) && lat > fast_figure)
      fail($sformatf(
           "flit %0d, x8 flit %0d after a slow one, still %0d cycles late",
           i,
           run_index[i],
           lat - fast_figure
           ));
    if (run_idle[i] >= int'(CATCH_IDLE_FLITS) && lat > fast_figure)
      fail($sformatf(
           "flit %0d, %0d idle flits after a slow one, still %0d cycles late",
           i,
           run_idle[i],
           lat - fast_figure
           ));
    // First flit of its run back at the fast-path figure
    if (lat <= fast_figure && !caught_up[anchor_of[i]]) begin
      caught_up[anchor_of[i]] = 1'b1;
      if (run_x8[i]) begin
        catch_x8_runs++;
        if (run_index[i] > worst_catch_x8) worst_catch_x8 = run_index[i];
      end else begin
        catch_idle_runs++;
        if (run_idle[i] > worst_catch_idle) worst_catch_idle = run_idle[i];
      end
    end
    if (run_index[i] == int'(LONG_RUN) && run_idle[i] == 0 && !run_x8[i] && !caught_up[anchor_of[i]]) begin
      payload_runs++;
      if (lat - fast_figure > payload_run_lag) payload_run_lag = lat - fast_figure;
    end
  endtask

  // CRC TERMS
  // Every status gets one term. A status with more than four errors in a codeword takes two passes.
  task automatic note_status_for_term();
    bit two_pass;
    two_pass = 1'b0;
    for (int s = 0; s < MAX_ERRS; s++) begin
      if (status.errs[s].valid && (s % 8) >= 4) two_pass = 1'b1;
    end
    if (term_due[status.slot] >= 0)
      fail($sformatf("status of slot %0d before its CRC term", status.slot));
    term_due[status.slot] = cycle;
    term_two_pass[status.slot] = two_pass;
    if (two_pass && int'(cycle) - last_status_cycle <= 2) close_to_two_pass++;
    if (int'(cycle) - last_two_pass_cycle <= 2) close_to_two_pass++;
    if (two_pass) last_two_pass_cycle = cycle;
    last_status_cycle = cycle;
  endtask

  task automatic check_term();
    int lat;
    if (term_due[term_slot] < 0) begin
      fail($sformatf("CRC term for slot %0d without a status", term_slot));
      return;
    end
    lat = cycle - term_due[term_slot];
    term_due[term_slot] = -1;
    terms++;
    if (term_two_pass[term_slot]) begin
      two_pass_terms++;
      term_hist_double[(lat<TERM_BINS)?lat : TERM_BINS-1]++;
    end else begin
      term_hist_single[(lat<TERM_BINS)?lat : TERM_BINS-1]++;
    end
    if (lat > worst_term) worst_term = lat;
    if (lat > TERM_LIMIT)
      fail($sformatf("CRC term of slot %0d %0d cycles after its status", term_slot, lat));
  endtask

  // IDLE MODEL
  // The decoder holds a flit from its accepted beat 0 until its last corrected beat has left. A last
  // beat that comes with the flush completes its flit, and any other beat with the flush is dropped.
  bit held_open = 1'b0;
  int owed = 0;  // flits complete at the input and not yet out
  int idle_checks = 0;
  int flush_with_last = 0;
  int flush_with_beat = 0;
  int partial_flits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_open <= 1'b0;
      owed <= 0;
    end else if (beat_valid && (beat_idx == BEAT_IDX_W'(FLIT_BEATS - 1))) begin
      held_open <= 1'b0;
      owed <= owed + 1;
    end else if (flush) begin
      held_open <= 1'b0;
    end else if (beat_valid && beat_idx == '0) begin
      held_open <= 1'b1;
    end
  end

  // MONITOR
  // The reset is synchronous: outputs must be low from the first edge that samples it low
  // through the cycle after the first edge that samples it high.
  logic [1:0] rst_seen = '0;
  always @(posedge clk) rst_seen <= {rst_seen[0], rst_n};

  always @(negedge clk) begin
    if (rst_seen != 2'b11) begin
      if (status_valid || out_valid || term_valid)
        fail("valid output in reset or in the first cycle after it");
      for (int s = 0; s < (1 << RX_SLOT_W); s++) term_due[s] = -1;
    end else begin
      flit_left = 1'b0;
      if (term_valid) check_term();
      if (status_valid) check_status();
      if (status_valid) note_status_for_term();
      if (out_valid) check_beat();
      idle_checks++;
      if (idle !== !(held_open || owed > 0))
        fail($sformatf("idle %0d with a flit open %0d and %0d flits owed", idle, held_open, owed));
      if (flit_left) owed--;
    end
  end

  // DRIVER
  task automatic idle_inputs();
    beat_valid = 1'b0;
    flush = 1'b0;
    beat = {16{$urandom}};
    beat_idx = BEAT_IDX_W'($urandom);
    fec = kd_fec_e'($urandom_range(0, 2));
    flit_num = 8'($urandom);
    ll_meta = kd_ll_meta_t'($urandom);
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  int committed = 0;  // flits since the last reset
  int cut_flits = 0;

  // Now and then the flush comes with a beat: with the last beat the flit is kept, with the beat
  // after a cut flit's last one that beat is dropped. A flit cut after three beats takes the flush
  // with its third beat instead, because a fourth would complete it, and the cycle after stays empty
  // so that the next flit starts in the same cycle either way.
  task automatic send_flit(int i);
    int beats;
    bit flush_on_beat;
    beats = (vecs[i].flush_after >= 0) ? vecs[i].flush_after : FLIT_BEATS;
    if (beats < FLIT_BEATS) begin
      flush_on_beat = (partial_flits % 2 == 1);
      partial_flits++;
    end else begin
      flush_on_beat = ($urandom_range(0, 7) == 0);
    end
    for (int b = 0; b < beats; b++) begin
      if (vecs[i].width == WIDTH_X8) begin
        idle_inputs();
        @(negedge clk);
      end
      idle_inputs();
      beat_valid = 1'b1;
      beat_idx = BEAT_IDX_W'(b);
      beat = vecs[i].raw[BEAT_W*b+:BEAT_W];
      width = vecs[i].width;
      if (b == 0) begin
        fec = vecs[i].fec;
        flit_num = vecs[i].flit_num;
      end
      if (b == FLIT_BEATS - 1) begin
        ll_meta = vecs[i].ll;
        last_beat_cycle[i] = cycle;
        exp_slot[i] = committed % 16;
        expect_out[i] = 1'b1;
        note_run(i);
        order.push_back(i);
        committed++;
        last_cycle = cycle;
        if (flush_on_beat) begin
          flush = 1'b1;
          flush_with_last++;
        end
      end
      if (flush_on_beat && beats == FLIT_BEATS - 1 && b == beats - 1) begin
        flush = 1'b1;
        flush_with_beat++;
      end
      @(negedge clk);
    end
    if (beats < FLIT_BEATS) begin
      idle_inputs();
      if (!(flush_on_beat && beats == FLIT_BEATS - 1)) begin
        flush = 1'b1;
        if (flush_on_beat) begin
          beat_valid = 1'b1;
          beat_idx = BEAT_IDX_W'(beats);
          beat = vecs[i].raw[BEAT_W*beats+:BEAT_W];
          flush_with_beat++;
        end
      end
      @(negedge clk);
    end
  endtask

  task automatic note_run(int i);
    if (vecs[i].fec != FEC_OFF && !vecs[i].fast) begin
      anchor = i;
      anchor_cycle = cycle;
      anchor_beats = 0;
      anchor_flits = 0;
      anchor_idle = 0;
      anchor_x8 = 1'b1;
      caught_up[i] = 1'b0;
      slow_gap[i] = NO_SLOW;
      return;
    end
    if (anchor_cycle == NO_SLOW) begin
      slow_gap[i] = NO_SLOW;
      return;
    end
    anchor_flits++;
    anchor_beats += flit_beats(i);
    if (vecs[i].width != WIDTH_X8) begin
      anchor_x8 = 1'b0;
      if (is_short(i)) anchor_idle++;
    end
    slow_gap[i] = cycle - anchor_cycle;
    beats_since[i] = anchor_beats;
    run_index[i] = anchor_flits;
    run_idle[i] = anchor_idle;
    run_x8[i] = anchor_x8;
    anchor_of[i] = anchor;
  endtask

  // A reset cuts every flit not yet fully delivered
  task automatic cut_outstanding();
    for (int k = out_pos; k < order.size(); k++) begin
      expect_out[order[k]] = 1'b0;
      cut_flits++;
    end
    out_pos = order.size();
    out_beat_count = 0;
    committed = 0;
    anchor_cycle = NO_SLOW;
  endtask

  int reset_at;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rs_dec_rand";
    load_vectors("rs_vectors.txt");
    $display("loaded %0d flits for %s", num_vecs, test_name);
    for (int i = 0; i < MAX_FLITS; i++) begin
      status_cycle[i] = -1;
      expect_out[i]   = 1'b0;
      caught_up[i]    = 1'b0;
    end
    for (int s = 0; s < (1 << RX_SLOT_W); s++) term_due[s] = -1;
    for (int b = 0; b < TERM_BINS; b++) begin
      term_hist_single[b] = 0;
      term_hist_double[b] = 0;
    end
    // Reset just after a flit that needs the slow path, so that flits are cut in every stage
    reset_at = -1;
    if (test_name == "rs_dec_reset") begin
      for (int i = num_vecs / 2; i < num_vecs; i++) begin
        if (reset_at < 0 && vecs[i-1].fec != FEC_OFF && !vecs[i-1].fast && vecs[i-1].flush_after < 0) begin
          reset_at = i;
        end
      end
      if (reset_at < 0) $fatal(1, "TEST FAILED: no slow flit to reset behind");
    end
    idle_inputs();
    do_reset(5);
    @(negedge clk);
    first_cycle = cycle;
    for (int i = 0; i < num_vecs; i++) begin
      if (i == reset_at) begin
        // Reset in mid flit with flits in every stage, then the next flit right after
        int partial;
        partial = $urandom_range(1, 3);
        for (int b = 0; b < partial; b++) begin
          idle_inputs();
          beat_valid = 1'b1;
          beat_idx   = BEAT_IDX_W'(b);
          @(negedge clk);
        end
        rst_n = 1'b0;
        idle_inputs();
        beat_valid = 1'b1;
        // Outputs of this cycle still belong to the flits before the reset
        @(posedge clk);
        cut_outstanding();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        idle_inputs();
      end
      send_flit(i);
    end
    idle_inputs();
    repeat (100) @(negedge clk);
    // Every committed flit must have left
    for (int k = 0; k < order.size(); k++) begin
      int i;
      i = order[k];
      if (expect_out[i] && status_cycle[i] < 0) fail($sformatf("flit %0d never got a status", i));
    end
    if (out_pos != order.size())
      fail($sformatf("%0d flits still without beats", order.size() - out_pos));
    for (int s = 0; s < (1 << RX_SLOT_W); s++) begin
      if (term_due[s] >= 0) fail($sformatf("status of slot %0d never got its CRC term", s));
    end
    if (!term_idle) fail("CRC term unit not idle after every flit has left");
    if (reset_at >= 0) begin
      $display("RESULT reset cut %0d flits in flight", cut_flits);
      if (cut_flits == 0) fail("the reset cut no flit in flight");
    end
    if (!idle) fail("not idle after every flit has left");
    if (flush_with_last == 0 || (partial_flits > 1 && flush_with_beat == 0))
      fail($sformatf(
           "flush with a last beat %0d, with another beat %0d", flush_with_last, flush_with_beat));
    if (test_name == "rs_dec_directed" && short_unc_flits == 0)
      fail("no uncorrectable flit left as beat 0 alone");
    if (worst_beat > BEAT_LIMIT)
      fail($sformatf("beats left %0d cycles after the last beat in", worst_beat));
    $display("RESULT flits %0d statuses %0d beats %0d in %0d cycles", order.size(), statuses,
             beats_out, last_cycle - first_cycle + 1);
    $display("RESULT corrected %0d uncorrectable %0d miscorrected %0d slow-path flits %0d",
             corrected_flits, uncorrectable, miscorrections, slow_flits);
    $display(
        "RESULT worst status latency: no FEC %0d, fast path %0d (limit %0d), slow path %0d (limit %0d), beyond t %0d",
        worst_off, worst_fast, FAST_LIMIT, worst_slow, SLOW_LIMIT, worst_unc);
    $display(
        "RESULT worst last beat in to last beat out %0d cycles (limit %0d), idle flits sent as beat 0 alone %0d",
        worst_beat, BEAT_LIMIT, short_flits);
    $display("RESULT uncorrectable flits sent as beat 0 alone %0d", short_unc_flits);
    $display(
        "RESULT fast flits after a slow flit %0d, at the fast-path figure %0d, worst lag otherwise %0d cycles",
        fast_after_slow, fast_back, worst_lag_back);
    $display(
        "RESULT runs of x8 flits back at the fast-path figure %0d, worst after %0d flits (limit %0d)",
        catch_x8_runs, worst_catch_x8, CATCH_X8_FLITS);
    $display(
        "RESULT runs at x16 back at the fast-path figure %0d, worst after %0d idle flits (limit %0d)",
        catch_idle_runs, worst_catch_idle, CATCH_IDLE_FLITS);
    $display(
        "RESULT runs of %0d or more payload flits at x16 still behind %0d, worst lag %0d cycles",
        LONG_RUN, payload_runs, payload_run_lag);
    $display("RESULT CRC terms %0d, two-pass %0d, worst %0d cycles after the status (limit %0d)",
             terms, two_pass_terms, worst_term, TERM_LIMIT);
    $display("RESULT statuses within two cycles of a two-pass status %0d", close_to_two_pass);
    for (int b = 0; b < TERM_BINS; b++) begin
      if (term_hist_single[b] > 0 || term_hist_double[b] > 0)
        $display(
            "RESULT CRC term %0d cycles after the status: single pass %0d, two passes %0d",
            b,
            term_hist_single[b],
            term_hist_double[b]
        );
    end
    $display("RESULT idle checked in %0d cycles, flush with a last beat %0d, with another beat %0d",
             idle_checks, flush_with_last, flush_with_beat);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
