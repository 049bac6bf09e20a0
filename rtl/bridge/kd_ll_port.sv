// LL port: input holding register, speculative tap on raw beats 0 and 2, copies and verdicts out.
module kd_ll_port
  import kd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_link_down,
    input  logic                            i_abort,
    input  logic                            i_rx_en,
    input  logic                            i_rx_drained,
    // user LL input
    input  logic                            i_ll_valid,
    output logic                            o_ll_ready,
    input  logic           [      LL_W-1:0] i_ll_data,
    input  logic           [  LL_TAG_W-1:0] i_ll_tag,
    input  logic           [  LL_LEN_W-1:0] i_ll_len,
    // holding register to kd_link_tx
    output logic                            o_tx_valid,
    output logic           [      LL_W-1:0] o_tx_data,
    output logic           [  LL_TAG_W-1:0] o_tx_tag,
    output logic           [  LL_LEN_W-1:0] o_tx_len,
    input  logic                            i_tx_take,
    input  logic                            i_tx_block,
    // LL tap on raw beats
    input  logic                            i_raw_valid,
    input  kd_beat_t                        i_raw_beat,
    input  logic           [BEAT_IDX_W-1:0] i_raw_idx,
    input  kd_width_e                       i_raw_width,
    input  logic                            i_tap_ahead,
    output kd_ll_meta_t                     o_ll_meta,
    output kd_ll_meta_t                     o_ll_meta2,     // window copy, a cycle after raw beat 2
    // verdict events and final copies from kd_link_rx
    input  logic                            i_vd_valid,
    input  logic           [  LL_IDX_W-1:0] i_vd_index,
    input  logic           [  LL_TAG_W-1:0] i_vd_tag,
    input  kd_llv_reason_e                  i_vd_reason,
    input  logic                            i_vd2_valid,
    input  logic           [  LL_IDX_W-1:0] i_vd2_index,
    input  logic           [  LL_TAG_W-1:0] i_vd2_tag,
    input  kd_llv_reason_e                  i_vd2_reason,
    input  logic                            i_fc_valid,
    output logic                            o_fc_ready,
    input  logic                            i_fc_hidden,
    input  logic           [  LL_IDX_W-1:0] i_fc_index,
    input  logic           [  LL_TAG_W-1:0] i_fc_tag,
    input  logic           [  LL_LEN_W-1:0] i_fc_len,
    input  logic           [      LL_W-1:0] i_fc_data,
    // user LL output and verdicts
    output logic                            o_llo_valid,
    output logic           [  LL_OUT_W-1:0] o_llo_data,
    output logic                            o_llo_last,
    output logic                            o_llo_final,
    output logic           [  LL_TAG_W-1:0] o_llo_tag,
    output logic           [  LL_LEN_W-1:0] o_llo_len,
    output logic           [  LL_IDX_W-1:0] o_llo_index,
    output logic                            o_llv_valid,
    output logic           [  LL_IDX_W-1:0] o_llv_index,
    output logic           [  LL_TAG_W-1:0] o_llv_tag,
    output logic                            o_llv_commit,
    output logic           [           1:0] o_llv_reason,
    output logic                            o_llv2_valid,
    output logic           [  LL_IDX_W-1:0] o_llv2_index,
    output logic           [  LL_TAG_W-1:0] o_llv2_tag,
    output logic                            o_llv2_commit,
    output logic           [           1:0] o_llv2_reason,
    output logic                            o_evt_flush
);

  localparam int unsigned INDEXES = 1 << LL_IDX_W;
  localparam int unsigned HIGH_W = LL_W - LL_OUT_W;  // bytes 32 to 55
  localparam int unsigned MSG_LSB = 64;  // message byte 0 is flit byte 8
  localparam int unsigned DESC_LSB = 32;  // descriptor is word 1
  localparam int unsigned VQ_W = LL_IDX_W + LL_TAG_W + 2;
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);

  // RESET GUARD
  logic ready_en_r;
  logic port_en;
  logic llo_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_en_r <= 1'b0;
    end else begin
      ready_en_r <= 1'b1;
    end
  end

  assign port_en = ready_en_r && i_rst_n;
  assign o_llo_valid = llo_valid_r && i_rst_n;

  // ===================== HOLDING REGISTER =====================
  logic hold_valid_r;
  logic ll_accept;
  logic flush;

  // Acceptance and flush both follow i_link_down in the same cycle, so a message accepted in the
  // first cycle of link-up is sent. A message taken in the cycle the link goes down has left.
  assign o_ll_ready = port_en && !hold_valid_r && !i_tx_block && !i_link_down;
  assign ll_accept = i_ll_valid && o_ll_ready;
  assign o_tx_valid = hold_valid_r;
  assign flush = i_link_down && hold_valid_r && !i_tx_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      o_evt_flush  <= 1'b0;
    end else begin
      o_evt_flush <= flush;
      if (ll_accept) hold_valid_r <= 1'b1;
      else if (i_tx_take || flush) hold_valid_r <= 1'b0;
    end
  end

  // Bytes beyond the length go out as zero
  logic [LL_W-1:0] in_data_masked;

  for (genvar k = 0; k < LL_BYTES; k++) begin : g_len_mask
    assign in_data_masked[8*k+:8] = (LL_LEN_W'(k) < i_ll_len) ? i_ll_data[8*k+:8] : 8'h00;
  end

  always_ff @(posedge i_clk) begin
    if (ll_accept) begin
      o_tx_data <= in_data_masked;
      o_tx_tag  <= i_ll_tag;
      o_tx_len  <= i_ll_len;
    end
  end

  // ===================== TAP =====================
  // The tap reads only the type and the LL bit of the header, and the descriptor without the number.
  // A window in beat 2 has the same word layout as beat 0, with its own header in word 0.
  // verilator lint_off UNUSEDSIGNAL
  kd_hdr_t raw_hdr;
  kd_ll_desc_t raw_desc;
  // verilator lint_on UNUSEDSIGNAL
  kd_seg_hdr_t raw_win_hdr;
  logic beat0;
  logic beat2;
  logic desc_ok;
  logic tap0;
  logic tap2;
  logic tap;
  logic last_beat;
  logic cut0;
  logic cut2;
  logic cut;
  logic cut2_owed_r;  // the window copy of a cut flit waits for its aborted verdict
  kd_flit_type_e raw_type_r;  // of the flit whose beats arrive
  logic [LL_IDX_W-1:0] index_r;  // index of the next emitted copy
  logic open0_r;  // the beat 0 copy waits for its flit's last beat
  logic open2_r;  // the same for the window copy
  logic flit_open_r;
  kd_ll_meta_t meta_r;
  kd_ll_meta_t meta2_r;
  logic hidden_assign;
  logic hidden_assigned_r;
  logic [LL_IDX_W-1:0] hidden_index_r;

  assign raw_hdr = i_raw_beat[31:0];
  assign raw_win_hdr = i_raw_beat[31:0];
  assign raw_desc = i_raw_beat[DESC_LSB+:32];
  assign beat0 = i_rx_en && i_raw_valid && (i_raw_idx == '0) && !i_abort;
  assign beat2 = i_rx_en && i_raw_valid && (i_raw_idx == BEAT_IDX_W'(WIN_BEAT)) && !i_abort;
  // A copy leaves only with a descriptor that a transmitter can send, whatever its message number.
  // Every copy then has a length of 1 to 56.
  assign desc_ok = (raw_desc.rsvd == '0) && (raw_desc.length != '0) &&
      (raw_desc.length <= LL_LEN_W'(LL_BYTES));
  assign tap0 = beat0 && raw_hdr.ll && (raw_hdr.ftype != FT_CONTROL) && desc_ok;
  // Only flits of the x8 format, read at x8, have a window
  assign tap2 = beat2 && (i_raw_width == WIDTH_X8) && (raw_type_r != FT_PAYLOAD) &&
      (raw_win_hdr == LL_WIN_HDR) && desc_ok;
  assign tap = tap0 || tap2;
  assign last_beat = i_raw_valid && (i_raw_idx == LAST_BEAT);
  assign flit_open_r = open0_r || open2_r;
  // An abort in the cycle of the last beat leaves the flit whole. The beat 0 copy of a cut flit
  // takes the verdict queue first, and its window copy follows a cycle later.
  assign cut0 = i_abort && open0_r && !last_beat;
  assign cut2 = i_abort && open2_r && !last_beat;
  assign cut = cut0 || (cut2 && !cut0) || cut2_owed_r;
  assign o_ll_meta = meta_r;
  assign o_ll_meta2 = meta2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r     <= '0;
      open0_r     <= 1'b0;
      open2_r     <= 1'b0;
      cut2_owed_r <= 1'b0;
      raw_type_r  <= FT_IDLE;
      meta_r      <= '0;
      meta2_r     <= '0;
    end else begin
      if (tap || hidden_assign) index_r <= index_r + 1'b1;
      if (tap0) open0_r <= 1'b1;
      else if (last_beat || i_abort) open0_r <= 1'b0;
      if (tap2) open2_r <= 1'b1;
      else if (last_beat || i_abort) open2_r <= 1'b0;
      cut2_owed_r <= cut0 && cut2;
      if (beat0) begin
        raw_type_r     <= raw_hdr.ftype;
        meta_r.emitted <= tap0;
        meta_r.tag     <= raw_desc.tag;
        meta_r.index   <= index_r;
      end
      if (beat2) begin
        meta2_r.emitted <= tap2;
        meta2_r.tag     <= raw_desc.tag;
        meta2_r.index   <= index_r;
      end
    end
  end

  // ===================== OUTPUT BEATS =====================
  typedef enum logic {
    SPEC_IDLE   = 1'b0,
    SPEC_SECOND = 1'b1
  } spec_state_e;

  spec_state_e spec_state_r;
  logic [HIGH_W-1:0] spec_high_r;
  logic [LL_TAG_W-1:0] spec_tag_r;
  logic [LL_LEN_W-1:0] spec_len_r;
  logic [LL_IDX_W-1:0] spec_index_r;
  logic final_second_r;
  logic [HIGH_W-1:0] final_high_r;
  logic final_start;
  logic hidden_ready;
  logic final_gap_r;  // the cycle after a raw beat other than beat 1 at x16
  logic final_slot;

  // While beats flow, a final copy starts only in the cycles of beats 0 and 2 at x16 and of every beat
  // at x8, when that beat makes no copy, so that a ready copy starts by its fourth cycle. It also
  // starts only when the lane layer shows no tap in the next cycle. Its second beat then never meets a
  // tap, which would push the speculative copy back by a cycle that the x8 latency budget does not
  // have. The flag covers the x16 beat 0 that follows x8 beat 3 at a width switch and the first beat
  // after the lanes find flit 0, which the beat pattern cannot show.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_gap_r <= 1'b0;
    end else begin
      final_gap_r <= i_raw_valid && (i_raw_width == WIDTH_X8 || i_raw_idx != BEAT_IDX_W'(1));
    end
  end

  assign final_slot = !i_tap_ahead && (!final_gap_r ||
      (i_raw_valid && (i_raw_width == WIDTH_X16) && (i_raw_idx == '0)));
  assign final_start = port_en && i_fc_valid && !final_second_r && (spec_state_r == SPEC_IDLE)
                       && !tap && final_slot && (!i_fc_hidden || hidden_ready);
  assign o_fc_ready = final_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_state_r   <= SPEC_IDLE;
      final_second_r <= 1'b0;
      llo_valid_r    <= 1'b0;
      o_llo_last     <= 1'b0;
      o_llo_final    <= 1'b0;
    end else begin
      llo_valid_r <= 1'b1;
      if (final_second_r) begin
        final_second_r <= 1'b0;
        o_llo_last     <= 1'b1;
        o_llo_final    <= 1'b1;
      end else if (tap) begin
        spec_state_r <= SPEC_SECOND;
        o_llo_last   <= 1'b0;
        o_llo_final  <= 1'b0;
      end else if (spec_state_r == SPEC_SECOND) begin
        spec_state_r <= SPEC_IDLE;
        o_llo_last   <= 1'b1;
        o_llo_final  <= 1'b0;
      end else if (final_start) begin
        final_second_r <= 1'b1;
        o_llo_last     <= 1'b0;
        o_llo_final    <= 1'b1;
      end else begin
        llo_valid_r <= 1'b0;
        o_llo_last  <= 1'b0;
        o_llo_final <= 1'b0;
      end
    end
  end

  // Output data and copy fields
  always_ff @(posedge i_clk) begin
    if (tap) begin
      spec_high_r  <= i_raw_beat[MSG_LSB+LL_OUT_W+:HIGH_W];
      spec_tag_r   <= raw_desc.tag;
      spec_len_r   <= raw_desc.length;
      spec_index_r <= index_r;
    end
    if (final_start) final_high_r <= i_fc_data[LL_W-1:LL_OUT_W];

    if (final_second_r) begin
      o_llo_data <= {{(LL_OUT_W - HIGH_W) {1'b0}}, final_high_r};
    end else if (tap) begin
      o_llo_data  <= i_raw_beat[MSG_LSB+:LL_OUT_W];
      o_llo_tag   <= raw_desc.tag;
      o_llo_len   <= raw_desc.length;
      o_llo_index <= index_r;
    end else if (spec_state_r == SPEC_SECOND) begin
      o_llo_data  <= {{(LL_OUT_W - HIGH_W) {1'b0}}, spec_high_r};
      o_llo_tag   <= spec_tag_r;
      o_llo_len   <= spec_len_r;
      o_llo_index <= spec_index_r;
    end else if (final_start) begin
      o_llo_data  <= i_fc_data[LL_OUT_W-1:0];
      o_llo_tag   <= i_fc_tag;
      o_llo_len   <= i_fc_len;
      o_llo_index <= i_fc_hidden ? hidden_index_r : i_fc_index;
    end
  end

  // ===================== VERDICTS =====================
  logic [INDEXES-1:0] pending_r;  // emitted copies without a verdict
  logic [INDEXES-1:0] stale_r;  // pending across a link-down, swept once the receiver drains
  logic [INDEXES-1:0][LL_TAG_W-1:0] pending_tag_r;
  logic vq_push;
  logic [VQ_W-1:0] vq_push_data;
  logic vq_full;
  logic vq_empty;
  logic vq_pop;
  logic [LL_IDX_W-1:0] vq_index;
  logic [LL_TAG_W-1:0] vq_tag;
  kd_llv_reason_e vq_reason;
  logic vd_take;
  logic [INDEXES-1:0] sweep_set;
  logic sweep_pick_valid;
  logic [LL_IDX_W-1:0] sweep_pick;
  logic sweep_take;
  logic verdict_load;
  logic [LL_IDX_W-1:0] verdict_index;

  // Every verdict from the receiver is passed on.
  assign vd_take = i_vd_valid;

  // Hidden message: new index and a poison verdict, then the final copy
  assign hidden_assign = port_en && i_fc_valid && i_fc_hidden && !hidden_assigned_r && !tap
                         && !vq_full && !cut;
  assign hidden_ready = hidden_assigned_r && vq_empty;

  always_comb begin
    vq_push = 1'b0;
    vq_push_data = '0;
    if (cut0) begin
      vq_push = 1'b1;
      vq_push_data = {meta_r.index, meta_r.tag, LLV_ABORTED};
    end else if (cut) begin
      vq_push = 1'b1;
      vq_push_data = {meta2_r.index, meta2_r.tag, LLV_ABORTED};
    end else if (hidden_assign) begin
      vq_push = 1'b1;
      vq_push_data = {index_r, i_fc_tag, LLV_CORRECTED};
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(VQ_W),
      .DEPTH(4)
  ) u_verdict_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (vq_push),
      .i_data (vq_push_data),
      .o_full (vq_full),
      .i_pop  (vq_pop),
      .o_data ({vq_index, vq_tag, vq_reason}),
      .o_empty(vq_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign vq_pop = !vd_take && !vq_empty;

  // Abort sweep of stale copies once the flits held at the link-down have left the receive path.
  // The receive path marks those flits, so after a quick link-up new flits do not hold the sweep
  // back and a stale copy is swept before its index can come round again.
  assign sweep_set = pending_r & stale_r;

  always_comb begin
    sweep_pick = '0;
    sweep_pick_valid = |sweep_set;
    for (int i = INDEXES - 1; i >= 0; i--) begin
      if (sweep_set[i]) sweep_pick = LL_IDX_W'(i);
    end
  end

  assign sweep_take   = i_rx_drained && sweep_pick_valid && !vd_take && !i_vd2_valid && vq_empty &&
      !vq_push;
  assign verdict_load = vd_take || vq_pop || sweep_take;
  assign o_llv_valid = verdict_load && port_en;
  always_comb begin
    if (vd_take) verdict_index = i_vd_index;
    else if (vq_pop) verdict_index = vq_index;
    else verdict_index = sweep_pick;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r         <= '0;
      stale_r           <= '0;
      hidden_assigned_r <= 1'b0;
    end else begin
      if (hidden_assign) hidden_assigned_r <= 1'b1;
      else if (final_start && i_fc_hidden) hidden_assigned_r <= 1'b0;

      if (i_link_down) stale_r <= stale_r | pending_r;
      if (verdict_load) begin
        pending_r[verdict_index] <= 1'b0;
        stale_r[verdict_index]   <= 1'b0;
      end
      if (i_vd2_valid) begin
        pending_r[i_vd2_index] <= 1'b0;
        stale_r[i_vd2_index]   <= 1'b0;
      end
      if (tap) begin
        pending_r[index_r] <= 1'b1;
        stale_r[index_r]   <= i_link_down;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap) pending_tag_r[index_r] <= raw_desc.tag;
    if (hidden_assign) hidden_index_r <= index_r;
  end

  // Verdicts leave in the cycle they are chosen: a register here would cost the fast-path verdict budget
  always_comb begin
    if (vd_take) begin
      o_llv_index  = i_vd_index;
      o_llv_tag    = i_vd_tag;
      o_llv_commit = (i_vd_reason == LLV_COMMIT);
      o_llv_reason = i_vd_reason;
    end else if (vq_pop) begin
      o_llv_index  = vq_index;
      o_llv_tag    = vq_tag;
      o_llv_commit = 1'b0;
      o_llv_reason = vq_reason;
    end else begin
      o_llv_index  = sweep_pick;
      o_llv_tag    = pending_tag_r[sweep_pick];
      o_llv_commit = 1'b0;
      o_llv_reason = LLV_ABORTED;
    end
  end

  // Window copies of the joiner take a second lane, because both verdicts of a flit are due together
  assign o_llv2_valid  = i_vd2_valid && port_en;
  assign o_llv2_index  = i_vd2_index;
  assign o_llv2_tag    = i_vd2_tag;
  assign o_llv2_commit = (i_vd2_reason == LLV_COMMIT);
  assign o_llv2_reason = i_vd2_reason;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hold_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ll_accept |-> !hold_valid_r);
  // No ready or valid in reset or in the first cycle after it
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) |-> !o_ll_ready && !o_fc_ready);
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) |-> !o_llo_valid && !o_llv_valid);
  // Valids towards the link layer may stay up in the first cycle of reset, which the link layer spends
  // in reset too, so the reset input does not reach its logic. The flag skips the first edge of a run,
  // before any register has seen reset.
  bit reset_edge_seen;
  initial reset_edge_seen = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) reset_edge_seen <= 1'b1;
  a_no_link_valid_after_reset :
  assert property (@(posedge i_clk) reset_edge_seen && !$past(i_rst_n) |-> !o_tx_valid);
  a_take_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_take |-> hold_valid_r);
  a_tap_after_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tap0 |-> (spec_state_r == SPEC_IDLE) && !flit_open_r);
  a_window_tap_after_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tap2 |-> (spec_state_r == SPEC_IDLE) && !open2_r);
  a_two_verdicts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_vd2_valid && verdict_load |-> i_vd2_index != verdict_index);
  a_window_verdict_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vd2_valid |-> pending_r[i_vd2_index]);
  a_copy_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_llo_valid |-> (o_llo_len != '0) && (o_llo_len <= LL_LEN_W'(LL_BYTES)));
  a_index_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap |-> !pending_r[index_r]);
  a_hidden_index_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hidden_assign |-> !pending_r[index_r]);
  a_verdict_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vd_valid |-> pending_r[i_vd_index]);
  a_sweep_stale_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_take |-> i_rx_drained && stale_r[sweep_pick]);
  a_verdict_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   vd_take |-> (i_vd_tag == pending_tag_r[i_vd_index]));
  a_cut_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut |-> !vq_full);
  a_copy_two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_llo_valid && !o_llo_last |=> o_llo_valid && o_llo_last);
  a_first_beat_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tap |=> o_llo_valid && !o_llo_last && !o_llo_final);
  a_final_clear_of_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_second_r |-> !tap);
  a_fc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fc_valid && !o_fc_ready |=> i_fc_valid);
  // A final copy without a poison verdict starts by its fourth cycle, because every four cycles of
  // one width hold a start cycle. The depth of the final copy queue in kd_ll_join rests on this. Where
  // the beat pattern changes the count starts again:
  //   - x16 to x8: the start cycles are five apart once, at the first x8 beat;
  //   - x8 to x16: x8 beat 3 is no start, because an x16 beat 0 follows, and the start cycles are up
  //     to seven apart once. That beat 3 is the only one with the tap flag, and it is not checked;
  //   - the lanes look for flit 0, the only time the tap flag is high in two cycles in a row;
  //   - an abort, after which the next flit can start at any cycle.
  logic [1:0] final_wait_r;
  kd_width_e last_width_r;
  logic tap_ahead_r;
  logic x8_to_x16;
  assign x8_to_x16 = i_raw_valid && i_raw_width == WIDTH_X8 && i_raw_idx == LAST_BEAT && i_tap_ahead;
  always_ff @(posedge i_clk) begin
    if (i_raw_valid) last_width_r <= i_raw_width;
    tap_ahead_r <= i_tap_ahead;
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_fc_valid || i_fc_hidden || o_fc_ready) final_wait_r <= '0;
    else if (i_raw_valid && i_raw_width != last_width_r) final_wait_r <= '0;
    else if (x8_to_x16 || (i_tap_ahead && tap_ahead_r) || i_abort) final_wait_r <= '0;
    else if (final_wait_r != 2'd3) final_wait_r <= final_wait_r + 1'b1;
  end
  a_final_within_four :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fc_valid && !i_fc_hidden && (final_wait_r == 2'd3) && !x8_to_x16 |-> o_fc_ready);
`endif

endmodule
