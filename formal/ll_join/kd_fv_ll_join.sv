// Proof harness for kd_ll_join: one verdict per emitted LL copy, one final copy per hidden message, drain.
module kd_fv_ll_join
  import kd_pkg::*;
#(
    localparam int unsigned SLOTS   = 1 << RX_SLOT_W,
    localparam int unsigned INDEXES = 1 << LL_IDX_W
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // link state, raw flits and the abort
    input  logic                 i_init,
    input  logic                 i_link_down,
    input  logic                 i_abort,
    input  logic                 i_raw_go,
    input  logic                 i_raw_ll,      // raw beat 0 qualifies for a speculative copy
    input  logic [ LL_TAG_W-1:0] i_raw_tag,
    input  kd_ll_num_t           i_raw_num,     // raw message number
    input  logic                 i_crc_bad,     // raw CRC differs in bit 0
    // decoder: statuses, terms and corrected beat 0, each taken only where the decoder could give it
    input  logic                 i_st_go,
    input  logic [RX_SLOT_W-1:0] i_st_slot,
    input  logic                 i_st_uncorr,
    input  logic                 i_st_touched,
    input  kd_ll_num_t           i_st_num_flip, // corrections of bytes 6 and 7
    input  logic                 i_fix_go,      // the term of this slot comes in the next cycle
    input  logic [RX_SLOT_W-1:0] i_fix_slot,
    input  logic                 i_fix_flip,    // correction term flips bit 0
    input  logic                 i_cb_go,
    input  logic                 i_cb_ll,       // corrected header has LL
    input  logic [ LL_TAG_W-1:0] i_cb_tag,
    input  logic                 i_fc_ready,
    output logic                 o_vd_valid,
    output logic [ LL_IDX_W-1:0] o_vd_index,
    output logic                 o_fc_valid,
    output logic                 o_fc_hidden,
    output logic                 o_drained
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);

  // The joiner compares CRC words as a whole, so one bit of each stands for all 32
  logic [31:0] crc_diff;
  logic [31:0] fix_delta;

  assign crc_diff  = {31'h0, i_crc_bad};
  assign fix_delta = {31'h0, i_fix_flip};

  // RAW BEATS
  // Beats of a flit come in order. After an abort the next flit starts at beat 0.
  logic [BEAT_IDX_W-1:0] raw_idx_r;
  logic raw_last;

  assign raw_last = i_raw_go && (raw_idx_r == LAST_BEAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) raw_idx_r <= '0;
    else if (i_raw_go) raw_idx_r <= raw_idx_r + 1'b1;
  end

  // Raw CRC one cycle after the last beat, as kd_crc_rx gives it
  logic crc_valid_r;
  logic [31:0] crc_diff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) crc_valid_r <= 1'b0;
    else crc_valid_r <= raw_last;
    crc_diff_r <= crc_diff;
  end

  // LL PORT MODEL
  // A copy leaves on raw beat 0 unless the abort comes with it. An abort before the
  // flit's last beat cuts the copy, and the LL port gives it the aborted verdict.
  logic tap;
  logic cut;
  logic copy_open_r;
  logic [LL_IDX_W-1:0] next_index_r;
  kd_ll_meta_t meta_r;
  kd_ll_num_t hdr_num_r;  // raw header and number of the open flit
  logic hdr_ll_r;
  logic [INDEXES-1:0] owed_r;  // emitted, not cut, no verdict yet
  logic [INDEXES-1:0][LL_TAG_W-1:0] tag_r;

  assign tap = i_raw_go && (raw_idx_r == '0) && !i_abort && i_raw_ll;
  assign cut = i_abort && copy_open_r && !raw_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_open_r  <= 1'b0;
      next_index_r <= '0;
      meta_r       <= '0;
      owed_r       <= '0;
    end else begin
      if (tap) copy_open_r <= 1'b1;
      else if (raw_last || i_abort) copy_open_r <= 1'b0;
      if (tap) next_index_r <= next_index_r + 1'b1;
      if (i_raw_go && (raw_idx_r == '0) && !i_abort) begin
        meta_r <= '{emitted: tap, tag: i_raw_tag, index: next_index_r};
        hdr_num_r <= i_raw_num;
        hdr_ll_r <= i_raw_ll;
      end
      if (cut) owed_r[meta_r.index] <= 1'b0;
      if (o_vd_valid) owed_r[o_vd_index] <= 1'b0;
      if (tap) owed_r[next_index_r] <= 1'b1;
    end
    if (tap) tag_r[next_index_r] <= i_raw_tag;
  end

  // DECODER MODEL
  // A beat that comes with the abort is kept only when it completes its flit. Complete
  // flits take consecutive slots, and each gets one status, one term and one beat 0.
  logic [RX_SLOT_W-1:0] tail_r;
  logic [RX_SLOT_W-1:0] head_r;
  logic [SLOTS-1:0] complete_r;
  logic [SLOTS-1:0] status_r;
  logic [SLOTS-1:0] termed_r;
  logic [SLOTS-1:0] pass_r;
  logic [SLOTS-1:0] touched_r;
  kd_ll_meta_t [SLOTS-1:0] slot_meta_r;
  kd_ll_num_t [SLOTS-1:0] slot_num_r;  // corrected at the status
  logic [SLOTS-1:0] slot_ll_r;
  logic [SLOTS-1:0] uncorr_r;
  logic [SLOTS-1:0][31:0] slot_crc_r;
  logic [SLOTS-1:0][LL_TAG_W-1:0] cb_tag_r;
  logic [2:0] cb_ll_count_r;
  logic st_valid;
  logic next_valid;
  logic fix_valid_r;
  logic fix_valid;
  logic [RX_SLOT_W-1:0] fix_slot_r;
  logic cb_valid;
  logic fix_pass;
  kd_dec_status_t status;
  kd_beat_t cb_beat;
  kd_hdr_t cb_hdr;
  kd_ll_desc_t cb_desc;

  assign st_valid = i_st_go && complete_r[i_st_slot] && !status_r[i_st_slot];
  assign next_valid = i_fix_go && status_r[i_fix_slot] && !termed_r[i_fix_slot] &&
      !(fix_valid && (fix_slot_r == i_fix_slot));
  assign fix_valid = fix_valid_r;
  // Beat 0 leaves in slot order once the flit has its status. At most four corrected headers
  // with LL come between resets, which keeps the final copy queue within its depth.
  assign cb_valid = i_cb_go && complete_r[head_r] && status_r[head_r] &&
      !(i_cb_ll && (cb_ll_count_r == 3'd4));
  assign fix_pass = !uncorr_r[fix_slot_r] && (fix_delta == slot_crc_r[fix_slot_r]);

  // A term comes in the cycle after its slot is announced, as kd_crc_fix gives it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fix_valid_r <= 1'b0;
    else fix_valid_r <= next_valid;
    fix_slot_r <= i_fix_slot;
  end

  // REPEAT MODEL
  // The delivered numbers since link-up or since the window last restarted, and the highest one.
  // A passing flit with LL in its corrected header is a repeat when its number is one of them and
  // lies less than 32 below the highest. A delivered number ahead of the highest by less than 32
  // becomes the highest, and one 32 or more away in either direction restarts the window.
`ifdef FORMAL
  localparam int unsigned DELIVERED = 4;  // three flits fit the bound
`else
  localparam int unsigned DELIVERED = 16;
`endif
  logic ref_valid_r;
  kd_ll_num_t ref_high_r;
  kd_ll_num_t [DELIVERED-1:0] ref_num_r;
  logic [DELIVERED-1:0] ref_used_r;
  logic [SLOTS-1:0] repeat_r;
  kd_ll_num_t fix_num;
  logic fix_near;
  logic fix_held;
  logic fix_repeat;
  logic fix_stale;
  logic fix_deliver;
  logic ref_full;
  logic ref_grows;  // a delivery that keeps the numbers held so far
  logic [$clog2(DELIVERED)-1:0] ref_free;
  logic [SLOTS-1:0] num_fixed_r;  // the status corrected the number

  assign fix_num = slot_num_r[fix_slot_r];
  assign fix_near = ref_valid_r && ((ref_high_r - fix_num) < kd_ll_num_t'(LL_WINDOW));

  always_comb begin
    fix_held = 1'b0;
    ref_full = 1'b1;
    ref_free = '0;
    for (int i = DELIVERED - 1; i >= 0; i--) begin
      if (ref_used_r[i] && (ref_num_r[i] == fix_num)) fix_held = 1'b1;
      if (!ref_used_r[i]) begin
        ref_full = 1'b0;
        ref_free = $clog2(DELIVERED)'(i);
      end
    end
  end

  assign fix_repeat = slot_ll_r[fix_slot_r] && fix_near && fix_held;
  assign fix_deliver = fix_valid && fix_pass && slot_ll_r[fix_slot_r] && !fix_repeat && !fix_stale;
  assign ref_grows = fix_deliver && ref_valid_r &&
      (fix_near || ((fix_num - ref_high_r) < kd_ll_num_t'(LL_WINDOW)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      ref_valid_r <= 1'b0;
      ref_high_r  <= '0;
      ref_used_r  <= '0;
    end else if (fix_deliver) begin
      ref_valid_r <= 1'b1;
      if (fix_near) begin
        ref_used_r[ref_free] <= 1'b1;
        ref_num_r[ref_free]  <= fix_num;
      end else if (ref_valid_r && ((fix_num - ref_high_r) < kd_ll_num_t'(LL_WINDOW))) begin
        ref_high_r           <= fix_num;
        ref_used_r[ref_free] <= 1'b1;
        ref_num_r[ref_free]  <= fix_num;
      end else begin
        ref_high_r   <= fix_num;
        ref_used_r   <= DELIVERED'(1);
        ref_num_r[0] <= fix_num;
      end
    end
    if (fix_valid) repeat_r[fix_slot_r] <= fix_repeat || fix_stale;
  end

  // LINK-UP MODEL
  // A flit complete and not yet joined at link-up, or still open then, belongs to the previous link.
  // Its join is refused like a repeat and leaves the delivered numbers alone.
  logic [SLOTS-1:0] unjoined_r;
  logic [SLOTS-1:0] old_link_r;
  logic [SLOTS-1:0] fix_mask;
  logic [SLOTS-1:0] open_mask;

  always_comb begin
    fix_mask = '0;
    fix_mask[fix_slot_r] = fix_valid;
    open_mask = '0;
    open_mask[tail_r] = (raw_idx_r != '0);
  end

  assign fix_stale = old_link_r[fix_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unjoined_r <= '0;
      old_link_r <= '0;
    end else begin
      if (raw_last) unjoined_r[tail_r] <= 1'b1;
      if (fix_valid) unjoined_r[fix_slot_r] <= 1'b0;
      if (i_init) old_link_r <= old_link_r | (unjoined_r & ~fix_mask) | open_mask;
      if (i_raw_go && (raw_idx_r == '0) && !i_abort) old_link_r[tail_r] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r        <= '0;
      head_r        <= '0;
      complete_r    <= '0;
      status_r      <= '0;
      termed_r      <= '0;
      cb_ll_count_r <= '0;
    end else begin
      if (raw_last) begin
        tail_r <= tail_r + 1'b1;
        complete_r[tail_r] <= 1'b1;
        status_r[tail_r] <= 1'b0;
        termed_r[tail_r] <= 1'b0;
      end
      if (st_valid) status_r[i_st_slot] <= 1'b1;
      if (fix_valid) termed_r[fix_slot_r] <= 1'b1;
      if (cb_valid) begin
        head_r <= head_r + 1'b1;
        complete_r[head_r] <= 1'b0;
        if (i_cb_ll) cb_ll_count_r <= cb_ll_count_r + 1'b1;
      end
    end
    if (raw_last) begin
      slot_meta_r[tail_r] <= meta_r;
      slot_num_r[tail_r]  <= hdr_num_r;
      slot_ll_r[tail_r]   <= hdr_ll_r;
      slot_crc_r[tail_r]  <= crc_diff;
    end
    if (st_valid) begin
      touched_r[i_st_slot]  <= i_st_touched;
      uncorr_r[i_st_slot]   <= i_st_uncorr;
      slot_num_r[i_st_slot] <= slot_num_r[i_st_slot] ^ i_st_num_flip;
      num_fixed_r[i_st_slot] <= (i_st_num_flip != '0);
    end
    if (fix_valid) pass_r[fix_slot_r] <= fix_pass;
    if (cb_valid) cb_tag_r[head_r] <= i_cb_tag;
  end

  always_comb begin
    status = '0;
    status.slot = i_st_slot;
    status.fec = FEC_P16;
    status.uncorrectable = i_st_uncorr;
    status.beat0_touched = i_st_touched;
    status.ll = slot_meta_r[i_st_slot];
    // Byte 6 lies in codeword A (entries 0 to 7) and byte 7 in codeword B (entries 8 to 15)
    status.errs[0] = '{valid: i_st_num_flip[7:0] != '0, pos: 8'd6, value: i_st_num_flip[7:0]};
    status.errs[MAX_ERRS/2] = '{valid: i_st_num_flip[15:8] != '0, pos: 8'd7, value: i_st_num_flip[15:8]};
    cb_hdr = '0;
    cb_hdr.ftype = FT_PAYLOAD;
    cb_hdr.ll = i_cb_ll;
    cb_desc = '0;
    cb_desc.tag = i_cb_tag;
    cb_beat = '0;
    cb_beat[31:0] = cb_hdr;
    cb_beat[63:32] = cb_desc;
  end

  // Every raw header is a payload header, and the number is free, so repeats occur
  kd_hdr_t raw_hdr;
  kd_ll_desc_t raw_desc;

  always_comb begin
    raw_hdr = '0;
    raw_hdr.ftype = FT_PAYLOAD;
    raw_hdr.ll = i_raw_ll;
    raw_desc = '0;
    raw_desc.tag = i_raw_tag;
    raw_desc.length = LL_LEN_W'(1);
    raw_desc.number = i_raw_num;
  end

  // JOINER
  logic [SLOTS-1:0] slot_known;
  kd_fec_e [SLOTS-1:0] slot_fec;
  logic [SLOTS-1:0][7:0] slot_flit_num;
  logic [SLOTS-1:0] slot_done;
  logic [SLOTS-1:0] slot_pass;
  logic [LL_TAG_W-1:0] vd_tag;
  kd_llv_reason_e vd_reason;
  logic [LL_IDX_W-1:0] fc_index;
  logic [LL_TAG_W-1:0] fc_tag;
  logic [LL_LEN_W-1:0] fc_len;
  logic [LL_W-1:0] fc_data;
  logic evt_crc_fail;
  logic evt_uncorr;
  logic [4:0] evt_corr_symbols;
  logic evt_ll_poison;
  logic idle;

  kd_ll_join dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init            (i_init),
      .i_link_down       (i_link_down),
      .i_abort           (i_abort),
      .i_raw_valid       (i_raw_go),
      .i_raw_hdr         (raw_hdr),
      .i_raw_desc        (raw_desc),
      .i_raw_idx         (raw_idx_r),
      .i_raw_width       (WIDTH_X16),
      .i_raw_low         ('0),
      .i_ll_meta2        ('0),
      .i_crc_valid       (crc_valid_r),
      .i_crc_calc        (crc_diff_r),
      .i_crc_rcvd        (32'h0),
      .i_status_valid    (st_valid),
      .i_status          (status),
      .i_fix_valid       (fix_valid),
      .i_fix_delta       (fix_delta),
      .i_fix_slot        (fix_slot_r),
      .i_next_valid      (next_valid),
      .i_next_slot       (i_fix_slot),
      .i_beat_valid      (cb_valid),
      .i_beat            (cb_beat),
      .i_beat_idx        (BEAT_IDX_W'(0)),
      .i_beat_slot       (head_r),
      .o_slot_known      (slot_known),
      .o_slot_fec        (slot_fec),
      .o_slot_flit_num   (slot_flit_num),
      .o_slot_done       (slot_done),
      .o_slot_pass       (slot_pass),
      .o_vd_valid        (o_vd_valid),
      .o_vd_index        (o_vd_index),
      .o_vd_tag          (vd_tag),
      .o_vd_reason       (vd_reason),
      .o_fc_valid        (o_fc_valid),
      .i_fc_ready        (i_fc_ready),
      .o_fc_hidden       (o_fc_hidden),
      .o_fc_index        (fc_index),
      .o_fc_tag          (fc_tag),
      .o_fc_len          (fc_len),
      .o_fc_data         (fc_data),
      .o_evt_crc_fail    (evt_crc_fail),
      .o_evt_uncorr      (evt_uncorr),
      .o_evt_corr_symbols(evt_corr_symbols),
      .o_evt_ll_poison   (evt_ll_poison),
      .o_idle            (idle),
      .o_drained         (o_drained)
  );

  // LINK-DOWN MODEL
  // Copies owed a verdict at a link-down are stale, as the LL port marks them. Once the joiner
  // reports the link-down drained, the port sweeps them, so no verdict may follow.
  logic [INDEXES-1:0] stale_r;
  logic stale_verdict;

  assign stale_verdict = o_vd_valid && stale_r[o_vd_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      if (i_link_down) stale_r <= stale_r | owed_r;
      if (cut) stale_r[meta_r.index] <= 1'b0;
      if (o_vd_valid) stale_r[o_vd_index] <= 1'b0;
      if (tap) stale_r[next_index_r] <= i_link_down;
    end
  end

  // FINAL COPY MODEL
  // A flit owes a final copy when its corrected header has LL, its CRC passed and a correction
  // touched beat 0. Final copies leave in slot order, so the copy taken is the first one owed.
  // It is hidden when no speculative copy was emitted for the flit.
  logic [SLOTS-1:0] cb_ll_r;
  logic [SLOTS-1:0] fc_owed_r;
  logic [3:0][RX_SLOT_W-1:0] fc_order_r;
  logic fc_taken;
  logic fc_any_owed;
  logic [RX_SLOT_W-1:0] fc_slot;
  logic joined_emitted;
  logic cb_owes;

  assign fc_taken = o_fc_valid && i_fc_ready;
  assign joined_emitted = fix_valid && slot_meta_r[fix_slot_r].emitted;
  assign cb_owes = i_cb_ll && touched_r[head_r] &&
      (termed_r[head_r] ? (pass_r[head_r] && !repeat_r[head_r]) :
                          (fix_valid && (fix_slot_r == head_r) && fix_pass && !fix_repeat &&
                           !fix_stale));

  always_comb begin
    fc_any_owed = 1'b0;
    fc_slot = '0;
    for (int k = 3; k >= 0; k--) begin
      if ((3'(k) < cb_ll_count_r) && fc_owed_r[fc_order_r[k]]) begin
        fc_any_owed = 1'b1;
        fc_slot = fc_order_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_owed_r <= '0;
    end else begin
      if (cb_valid) fc_owed_r[head_r] <= cb_owes;
      if (fix_valid && cb_ll_r[fix_slot_r] && !complete_r[fix_slot_r] && fix_pass &&
          touched_r[fix_slot_r] && !fix_repeat && !fix_stale) begin
        fc_owed_r[fix_slot_r] <= 1'b1;
      end
      if (fc_taken) fc_owed_r[fc_slot] <= 1'b0;
    end
    if (cb_valid) cb_ll_r[head_r] <= i_cb_ll;
    if (cb_valid && i_cb_ll) fc_order_r[cb_ll_count_r[1:0]] <= head_r;
  end

  // Proof properties are written once in the one-expression form for the solver and once as
  // concurrent assertions for the simulation twin.
`ifdef FORMAL
  // FORMAL FORM (one expression per property)
  logic first_r = 1'b1;
  logic cut_seen_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (cut) cut_seen_r <= 1'b1;
  end

  u_first_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // A verdict only for a copy that is owed one: emitted, not cut, none given yet
  a_verdict_owed :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd_valid || owed_r[o_vd_index]);
  a_verdict_tag :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd_valid || (vd_tag == tag_r[o_vd_index]));
  // Every joined flit with an emitted copy gives that copy its verdict, and no other flit gives one
  a_verdict_at_join :
  assert property (@(posedge i_clk) !i_rst_n || !joined_emitted ||
                   (o_vd_valid && (o_vd_index == slot_meta_r[fix_slot_r].index)));
  a_verdict_only_at_join :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd_valid || joined_emitted);
  // A passing repeat or flit of the previous link is aborted, and nothing else is aborted at the join
  a_repeat_aborted :
  assert property (@(posedge i_clk) !i_rst_n || !joined_emitted ||
                   ((vd_reason == LLV_ABORTED) == (fix_pass && (fix_repeat || fix_stale))));
  // The model never runs out of room for delivered numbers
  a_model_room :
  assert property (@(posedge i_clk) !i_rst_n || !ref_grows || !ref_full);
  // One final copy per flit that owes one, hidden exactly when no copy was emitted
  a_final_owed :
  assert property (@(posedge i_clk) !i_rst_n || !fc_taken || fc_any_owed);
  a_final_hidden :
  assert property (@(posedge i_clk) !i_rst_n || !fc_taken ||
                   (o_fc_hidden == !slot_meta_r[fc_slot].emitted));
  a_final_tag :
  assert property (@(posedge i_clk) !i_rst_n || !fc_taken || (fc_tag == cb_tag_r[fc_slot]));
  // No verdict for a copy of the last link-down once the joiner reports it drained
  a_drained_no_stale :
  assert property (@(posedge i_clk) !i_rst_n || !stale_verdict || !o_drained);

  c_verdict_after_cut :
  cover property (@(posedge i_clk) i_rst_n && o_vd_valid && cut_seen_r);
  c_abort_with_last_beat :
  cover property (@(posedge i_clk) i_rst_n && i_abort && raw_last && copy_open_r);
  c_cut :
  cover property (@(posedge i_clk) i_rst_n && cut);
  c_hidden_final :
  cover property (@(posedge i_clk) i_rst_n && fc_taken && o_fc_hidden);
  c_stale_verdict :
  cover property (@(posedge i_clk) i_rst_n && stale_verdict && !i_link_down);
  c_repeat :
  cover property (@(posedge i_clk) i_rst_n && o_vd_valid && (vd_reason == LLV_ABORTED) && !fix_stale);
  c_old_link_join :
  cover property (@(posedge i_clk) i_rst_n && joined_emitted && fix_stale && fix_pass);
  c_repeat_corrected_number :
  cover property (@(posedge i_clk) i_rst_n && o_vd_valid && (vd_reason == LLV_ABORTED) &&
                  !fix_stale && num_fixed_r[fix_slot_r]);
  c_new_behind :
  cover property (@(posedge i_clk) i_rst_n && fix_deliver && fix_near);
  c_restart_behind :
  cover property (@(posedge i_clk) i_rst_n && fix_deliver && ref_valid_r && !fix_near &&
                  ((ref_high_r - fix_num) < kd_ll_num_t'(16'h8000)));
`else
  // CONCURRENT FORM (simulation)
  a_verdict_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd_valid |-> owed_r[o_vd_index]);
  a_verdict_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd_valid |-> vd_tag == tag_r[o_vd_index]);
  a_verdict_at_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   joined_emitted |-> o_vd_valid && (o_vd_index == slot_meta_r[fix_slot_r].index));
  a_verdict_only_at_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd_valid |-> joined_emitted);
  a_repeat_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   joined_emitted |-> (vd_reason == LLV_ABORTED) == (fix_pass && (fix_repeat || fix_stale)));
  a_model_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_grows |-> !ref_full);
  a_final_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fc_taken |-> fc_any_owed);
  a_final_hidden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fc_taken |-> o_fc_hidden == !slot_meta_r[fc_slot].emitted);
  a_final_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fc_taken |-> fc_tag == cb_tag_r[fc_slot]);
  a_drained_no_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_verdict |-> !o_drained);
`endif

endmodule
