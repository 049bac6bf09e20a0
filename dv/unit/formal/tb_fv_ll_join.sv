// Random flits, aborts, statuses, terms and corrected beats into the LL joiner proof harness.
module tb_fv_ll_join;
  import kd_pkg::*;

  localparam int unsigned EPOCHS = 1500;
  localparam int unsigned EPOCH_CYCLES = 60;  // the proof's small size: four LL headers per epoch
  localparam int unsigned WATCHDOG = EPOCHS * (EPOCH_CYCLES + 10) + 100;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_init;
  logic i_link_down;
  logic i_abort;
  logic i_raw_go;
  logic i_raw_ll;
  logic [LL_TAG_W-1:0] i_raw_tag;
  kd_ll_num_t i_raw_num;
  logic i_crc_bad;
  logic i_raw_x8;
  kd_flit_type_e i_raw_type;
  logic i_win_bad;
  logic i_st_go;
  logic [RX_SLOT_W-1:0] i_st_slot;
  logic i_st_uncorr;
  logic i_st_touched;
  kd_ll_num_t i_st_num_flip;
  kd_ll_num_t i_st_num2_flip;
  logic i_st_win_fix;
  logic i_st_win_touch;
  logic i_fix_go;
  logic [RX_SLOT_W-1:0] i_fix_slot;
  logic i_fix_flip;
  logic i_cb_go;
  logic i_cb_ll;
  logic [LL_TAG_W-1:0] i_cb_tag;
  logic i_fc_ready;
  logic o_vd_valid;
  logic [LL_IDX_W-1:0] o_vd_index;
  logic o_vd2_valid;
  logic [LL_IDX_W-1:0] o_vd2_index;
  logic o_fc_valid;
  logic o_fc_hidden;
  logic o_drained;

  kd_fv_ll_join harness (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (i_init),
      .i_link_down (i_link_down),
      .i_abort     (i_abort),
      .i_raw_go    (i_raw_go),
      .i_raw_ll    (i_raw_ll),
      .i_raw_tag   (i_raw_tag),
      .i_raw_num   (i_raw_num),
      .i_crc_bad   (i_crc_bad),
      .i_raw_x8    (i_raw_x8),
      .i_raw_type  (i_raw_type),
      .i_win_bad   (i_win_bad),
      .i_st_go     (i_st_go),
      .i_st_slot   (i_st_slot),
      .i_st_uncorr (i_st_uncorr),
      .i_st_touched(i_st_touched),
      .i_st_num_flip(i_st_num_flip),
      .i_st_num2_flip(i_st_num2_flip),
      .i_st_win_fix(i_st_win_fix),
      .i_st_win_touch(i_st_win_touch),
      .i_fix_go    (i_fix_go),
      .i_fix_slot  (i_fix_slot),
      .i_fix_flip  (i_fix_flip),
      .i_cb_go     (i_cb_go),
      .i_cb_ll     (i_cb_ll),
      .i_cb_tag    (i_cb_tag),
      .i_fc_ready  (i_fc_ready),
      .o_vd_valid  (o_vd_valid),
      .o_vd_index  (o_vd_index),
      .o_vd2_valid (o_vd2_valid),
      .o_vd2_index (o_vd2_index),
      .o_fc_valid  (o_fc_valid),
      .o_fc_hidden (o_fc_hidden),
      .o_drained   (o_drained)
  );

  always #1 i_clk = ~i_clk;

  int unsigned cycles = 0;
  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
  end

  // COVERAGE
  int unsigned verdicts = 0;
  int unsigned cuts = 0;
  int unsigned aborts_on_last = 0;
  int unsigned hidden_finals = 0;
  int unsigned finals = 0;
  int unsigned stale_verdicts = 0;
  int unsigned repeats = 0;
  int unsigned new_behind = 0;
  int unsigned restarts = 0;
  int unsigned fixed_repeats = 0;
  int unsigned old_link_joins = 0;
  int unsigned window_verdicts = 0;
  int unsigned both_verdicts = 0;
  int unsigned window_cuts = 0;
  int unsigned window_repeats = 0;
  int unsigned window_repeats_of_beat0 = 0;
  int unsigned window_fixed_repeats = 0;
  int unsigned window_finals = 0;
  int unsigned window_hidden_finals = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (o_vd_valid) verdicts++;
      if (harness.cut) cuts++;
      if (i_abort && harness.raw_last && harness.copy_open_r) aborts_on_last++;
      if (harness.stale_verdict) stale_verdicts++;
      if (o_vd_valid && harness.vd_reason == LLV_ABORTED && !harness.fix_stale) repeats++;
      if (harness.joined_emitted && harness.fix_stale && harness.fix_pass) old_link_joins++;
      if (o_vd_valid && harness.vd_reason == LLV_ABORTED && !harness.fix_stale &&
          harness.num_fixed_r[harness.i_fix_slot])
        fixed_repeats++;
      if (harness.fix_deliver && harness.fix_near) new_behind++;
      if (harness.fix_deliver && harness.ref_r.valid && !harness.fix_near &&
          ((harness.fix_num - harness.ref_r.high) >= kd_ll_num_t'(LL_WINDOW)))
        restarts++;
      if (harness.fc_taken) begin
        finals++;
        if (o_fc_hidden) hidden_finals++;
        if (harness.fc_win) window_finals++;
        if (harness.fc_win && o_fc_hidden) window_hidden_finals++;
      end
      if (o_vd2_valid) window_verdicts++;
      if (o_vd_valid && o_vd2_valid) both_verdicts++;
      if (harness.cut2) window_cuts++;
      if (o_vd2_valid && harness.vd2_reason == LLV_ABORTED && !harness.fix_stale) begin
        window_repeats++;
        if (harness.fix_deliver && (harness.fix_num2 == harness.fix_num)) window_repeats_of_beat0++;
        if (harness.num2_fixed_r[harness.i_fix_slot]) window_fixed_repeats++;
      end
    end
  end

  int seed = 1;

  // Every slot and term choice is random; the harness takes only those the decoder could give
  task automatic drive_cycle();
    i_init = ($urandom_range(0, 99) == 0);
    i_link_down = ($urandom_range(0, 39) == 0);
    // Numbers near one another, far apart and across the wrap
    case ($urandom_range(0, 9))
      0: i_raw_num = 16'hffff;
      1: i_raw_num = 16'd31;
      2: i_raw_num = 16'd32;
      3: i_raw_num = 16'h8000;
      4: i_raw_num = kd_ll_num_t'($urandom);
      default: i_raw_num = kd_ll_num_t'($urandom_range(0, 3));
    endcase
    i_abort = ($urandom_range(0, 29) == 0);
    i_raw_go = ($urandom_range(0, 3) != 0);
    i_raw_ll = ($urandom_range(0, 1) == 0);
    i_raw_tag = LL_TAG_W'($urandom);
    i_crc_bad = ($urandom_range(0, 3) == 0);
    i_raw_x8 = ($urandom_range(0, 1) == 0);
    i_raw_type = kd_flit_type_e'($urandom_range(0, 3));
    i_win_bad = ($urandom_range(0, 4) == 0);
    i_st_go = ($urandom_range(0, 1) == 0);
    i_st_slot = harness.head_r + RX_SLOT_W'($urandom_range(0, 3));
    i_st_uncorr = ($urandom_range(0, 7) == 0);
    i_st_touched = ($urandom_range(0, 1) == 0);
    i_st_num_flip = ($urandom_range(0, 7) == 0) ? kd_ll_num_t'($urandom_range(1, 3)) : '0;
    i_st_num2_flip = ($urandom_range(0, 7) == 0) ? kd_ll_num_t'($urandom_range(1, 3)) : '0;
    i_st_win_fix = ($urandom_range(0, 9) == 0);
    i_st_win_touch = ($urandom_range(0, 2) == 0);
    i_fix_go = ($urandom_range(0, 1) == 0);
    i_fix_slot = harness.head_r + RX_SLOT_W'($urandom_range(0, 3));
    i_fix_flip = ($urandom_range(0, 3) == 0);
    i_cb_go = ($urandom_range(0, 2) == 0);
    i_cb_ll = ($urandom_range(0, 1) == 0);
    i_cb_tag = LL_TAG_W'($urandom);
    i_fc_ready = ($urandom_range(0, 2) != 0);
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    drive_cycle();
    for (int e = 0; e < EPOCHS; e++) begin
      @(negedge i_clk);
      i_rst_n = 1'b0;
      drive_cycle();
      @(negedge i_clk);
      i_rst_n = 1'b1;
      for (int c = 0; c < EPOCH_CYCLES; c++) begin
        drive_cycle();
        @(negedge i_clk);
      end
    end
    $display(
        "RESULT formal_ll_join verdicts=%0d cuts=%0d aborts_on_last_beat=%0d finals=%0d hidden=%0d stale=%0d repeats=%0d",
        verdicts, cuts, aborts_on_last, finals, hidden_finals, stale_verdicts, repeats);
    $display(
        "RESULT formal_ll_join repeats_by_corrected_number=%0d new_behind_high=%0d window_restarts=%0d old_link_joins=%0d",
        fixed_repeats, new_behind, restarts, old_link_joins);
    $display(
        "RESULT formal_ll_join x8: verdicts=%0d both_lanes=%0d cuts=%0d repeats=%0d repeats_of_beat0=%0d repeats_by_corrected_number=%0d finals=%0d hidden=%0d",
        window_verdicts, both_verdicts, window_cuts, window_repeats, window_repeats_of_beat0,
        window_fixed_repeats, window_finals, window_hidden_finals);
    if (verdicts == 0 || cuts == 0 || aborts_on_last == 0 || hidden_finals == 0 ||
        stale_verdicts == 0 || repeats == 0 || fixed_repeats == 0 || new_behind == 0 || restarts == 0 ||
        old_link_joins == 0 || window_verdicts == 0 || both_verdicts == 0 || window_cuts == 0 ||
        window_repeats == 0 || window_repeats_of_beat0 == 0 || window_fixed_repeats == 0 ||
        window_finals == 0 || window_hidden_finals == 0)
      $fatal(1, "TEST FAILED: a case was never reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
