// Proof harness for kd_ll_join: one verdict per emitted LL copy, one final copy per hidden message, drain.
module kd_fv_ll_join
  import kd_pkg::*;
#(
    parameter bit X8 = 1'b1,  // flits may be read at x8, with the LL window in beat 2
    localparam int unsigned SLOTS = 1 << RX_SLOT_W,
    localparam int unsigned INDEXES = 1 << LL_IDX_W
) (
    input logic i_clk,
    input logic i_rst_n,
    // link state, raw flits and the abort
    input logic i_init,
    input logic i_link_down,
    input logic i_abort,
    input logic i_raw_go,
    input logic i_raw_ll,  // raw beat 0 qualifies for a speculative copy
    input logic [LL_TAG_W-1:0] i_raw_tag,
    input kd_ll_num_t i_raw_num,  // raw message number
    input logic i_crc_bad,  // raw CRC differs in bit 0
    input logic i_raw_x8,  // the flit is read at x8
    input kd_flit_type_e i_raw_type,
    input logic i_win_bad,  // raw word 32 is no window header
    // decoder: statuses, terms and corrected beats, each taken only where the decoder could give it
    input logic i_st_go,
    input logic [RX_SLOT_W-1:0] i_st_slot,
    input logic i_st_uncorr,
    input logic i_st_touched,
    input kd_ll_num_t i_st_num_flip,  // corrections of bytes 6 and 7
    input kd_ll_num_t i_st_num2_flip,  // corrections of bytes 134 and 135
    input logic i_st_win_fix,  // correction of word 32
    input logic i_st_win_touch,  // another correction in the window
    input logic i_fix_go,
    input logic [RX_SLOT_W-1:0] i_fix_slot,
    input logic i_fix_flip,  // correction term flips bit 0
    input logic i_cb_go,
    input logic i_cb_ll,  // corrected header has LL, or beat 2 a window
    input logic [LL_TAG_W-1:0] i_cb_tag,
    input logic i_fc_ready,
    output logic o_vd_valid,
    output logic [LL_IDX_W-1:0] o_vd_index,
    output logic o_vd2_valid,
    output logic [LL_IDX_W-1:0] o_vd2_index,
    output logic o_fc_valid,
    output logic o_fc_hidden,
    output logic o_drained
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam logic [BEAT_IDX_W-1:0] WINDOW_BEAT = BEAT_IDX_W'(WIN_BEAT);
  localparam int unsigned WIN_BYTE = SPLIT_WORD * 4;  // window header, then descriptor

  // The joiner compares CRC words as a whole, so one bit of each stands for all 32
  logic [31:0] crc_diff;
  logic [31:0] fix_delta;

  assign crc_diff  = {31'h0, i_crc_bad};
  assign fix_delta = {31'h0, i_fix_flip};

  // RAW BEATS
  // Beats of a flit come in order. After an abort the next flit starts at beat 0. The width and the
  // type are chosen at beat 0 and held for the flit.
  logic [BEAT_IDX_W-1:0] raw_idx_r;
  logic raw_last;
  logic raw_beat0;
  logic raw_beat2;
  logic flit_x8_r;
  kd_flit_type_e flit_type_r;
  logic flit_x8;
  kd_flit_type_e flit_type;

  assign raw_last  = i_raw_go && (raw_idx_r == LAST_BEAT);
  assign raw_beat0 = i_raw_go && (raw_idx_r == '0);
  assign raw_beat2 = i_raw_go && (raw_idx_r == WINDOW_BEAT);
  assign flit_x8   = (raw_idx_r == '0) ? (X8 && i_raw_x8) : flit_x8_r;
  assign flit_type = (raw_idx_r == '0) ? (X8 ? i_raw_type : FT_PAYLOAD) : flit_type_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) raw_idx_r <= '0;
    else if (i_raw_go) raw_idx_r <= raw_idx_r + 1'b1;
    flit_x8_r   <= flit_x8;
    flit_type_r <= flit_type;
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
  // A copy leaves on raw beat 0 unless the abort comes with it, and at x8 on raw beat 2 when the flit
  // type allows a window and word 32 is a window header. An abort before the flit's last beat cuts
  // every open copy of the flit, and the LL port gives each the aborted verdict.
  logic tap;
  logic tap2;
  logic cut;
  logic cut2;
  logic copy_open_r;
  logic copy2_open_r;
  logic [LL_IDX_W-1:0] next_index_r;
  kd_ll_meta_t meta_r;
  kd_ll_meta_t meta2_r;
  kd_ll_num_t hdr_num_r;  // raw header and number of the open flit
  logic hdr_ll_r;
  kd_ll_num_t win_num_r;  // raw window of the open flit
  logic win_bad_r;
  logic [INDEXES-1:0] owed_r;  // emitted, not cut, no verdict yet
  logic [INDEXES-1:0][LL_TAG_W-1:0] tag_r;

  assign tap  = raw_beat0 && !i_abort && i_raw_ll && (flit_type != FT_CONTROL);
  assign tap2 = raw_beat2 && !i_abort && flit_x8 && (flit_type != FT_PAYLOAD) && !i_win_bad;
  assign cut  = i_abort && copy_open_r && !raw_last;
  assign cut2 = i_abort && copy2_open_r && !raw_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_open_r  <= 1'b0;
      copy2_open_r <= 1'b0;
      next_index_r <= '0;
      meta_r       <= '0;
      meta2_r      <= '0;
      owed_r       <= '0;
    end else begin
      if (tap) copy_open_r <= 1'b1;
      else if (raw_last || i_abort) copy_open_r <= 1'b0;
      if (tap2) copy2_open_r <= 1'b1;
      else if (raw_last || i_abort) copy2_open_r <= 1'b0;
      if (tap || tap2) next_index_r <= next_index_r + 1'b1;
      if (raw_beat0 && !i_abort) begin
        meta_r <= '{emitted: tap, tag: i_raw_tag, index: next_index_r};
        hdr_num_r <= i_raw_num;
        hdr_ll_r <= i_raw_ll && (flit_type != FT_CONTROL);
      end
      if (raw_beat2 && !i_abort) begin
        meta2_r   <= '{emitted: tap2, tag: i_raw_tag, index: next_index_r};
        win_num_r <= i_raw_num;
        win_bad_r <= i_win_bad;
      end
      if (cut) owed_r[meta_r.index] <= 1'b0;
      if (cut2) owed_r[meta2_r.index] <= 1'b0;
      if (o_vd_valid) owed_r[o_vd_index] <= 1'b0;
      if (o_vd2_valid) owed_r[o_vd2_index] <= 1'b0;
      if (tap || tap2) owed_r[next_index_r] <= 1'b1;
    end
    if (tap || tap2) tag_r[next_index_r] <= i_raw_tag;
  end

  // DECODER MODEL
  // A beat that comes with the abort is kept only when it completes its flit. Complete flits take
  // consecutive slots, and each gets one status and one term, and then its corrected beat 0 and at
  // x8 its beat 2. Beats 1 and 3 do not reach the joiner's checks and are left out.
  logic [RX_SLOT_W-1:0] tail_r;
  logic [RX_SLOT_W-1:0] head_r;
  logic cb_second_r;  // the next corrected beat is beat 2 of the head flit
  logic [SLOTS-1:0] complete_r;
  logic [SLOTS-1:0] status_r;
  logic [SLOTS-1:0] termed_r;
  logic [SLOTS-1:0] pass_r;
  logic [SLOTS-1:0] touched_r;
  logic [SLOTS-1:0] win_touched_r;
  kd_ll_meta_t [SLOTS-1:0] slot_meta_r;
  kd_ll_meta_t [SLOTS-1:0] slot_meta2_r;
  kd_ll_num_t [SLOTS-1:0] slot_num_r;  // corrected at the status
  kd_ll_num_t [SLOTS-1:0] slot_num2_r;
  logic [SLOTS-1:0] slot_ll_r;
  logic [SLOTS-1:0] slot_x8_r;
  logic [SLOTS-1:0] slot_win_type_r;  // the type allows a window
  logic [SLOTS-1:0] slot_win_r;  // a window after the corrections of word 32
  logic [SLOTS-1:0] uncorr_r;
  logic [SLOTS-1:0][31:0] slot_crc_r;
  logic [SLOTS-1:0][LL_TAG_W-1:0] cb_tag_r;
  logic [SLOTS-1:0][LL_TAG_W-1:0] cb2_tag_r;
  logic [2:0] cb_ll_count_r;
  logic st_valid;
  logic next_valid;
  logic fix_valid_r;
  logic fix_valid;
  logic [RX_SLOT_W-1:0] fix_slot_r;
  logic cb_valid;
  logic cb_pushes;  // the corrected beat puts a final copy into the joiner's queue
  logic fix_pass;
  kd_dec_status_t status;
  kd_beat_t cb_beat;
  kd_hdr_t cb_hdr;
  kd_ll_desc_t cb_desc;
  kd_seg_hdr_t cb_win_hdr;

  assign st_valid = i_st_go && complete_r[i_st_slot] && !status_r[i_st_slot];
  assign next_valid = i_fix_go && status_r[i_fix_slot] && !termed_r[i_fix_slot] &&
      !(fix_valid && (fix_slot_r == i_fix_slot));
  assign fix_valid = fix_valid_r;

  // A term comes in the cycle after its slot is announced, as kd_crc_fix gives it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fix_valid_r <= 1'b0;
    else fix_valid_r <= next_valid;
    fix_slot_r <= i_fix_slot;
  end
  // Corrected beats leave in slot order once the flit has its status. At most four final copies
  // enter the joiner's queue between resets, which keeps the queue within its depth.
  assign cb_pushes = i_cb_ll && (!cb_second_r || slot_win_type_r[head_r]);
  assign cb_valid = i_cb_go && complete_r[head_r] && status_r[head_r] &&
      !(cb_pushes && (cb_ll_count_r == 3'd4));
  assign fix_pass = !uncorr_r[fix_slot_r] && (fix_delta == slot_crc_r[fix_slot_r]);

  // REPEAT MODEL
  // The delivered numbers since link-up or since the window last restarted, and the highest one.
  // A passing message is a repeat when its number is one of them and lies less than 32 below the
  // highest. A delivered number ahead of the highest by less than 32 becomes the highest, and one
  // 32 or more away in either direction restarts the window. The window message of a flit is
  // checked after its beat 0 message, against the list that check left.
`ifdef FORMAL
  localparam int unsigned DELIVERED = X8 ? 6 : 4;  // three flits fit the bound
`else
  localparam int unsigned DELIVERED = 32;
`endif
  localparam int unsigned FREE_W = $clog2(DELIVERED);

  typedef struct packed {
    logic                               valid;
    kd_ll_num_t                         high;
    logic [DELIVERED-1:0]               used;
    logic [DELIVERED-1:0][LL_NUM_W-1:0] numbers;
  } delivered_t;

  function automatic logic ref_near(delivered_t list, kd_ll_num_t number);
    return list.valid && ((list.high - number) < kd_ll_num_t'(LL_WINDOW));
  endfunction

  function automatic logic ref_held(delivered_t list, kd_ll_num_t number);
    logic held;
    held = 1'b0;
    for (int i = 0; i < DELIVERED; i++) begin
      if (list.used[i] && (list.numbers[i] == number)) held = 1'b1;
    end
    return ref_near(list, number) && held;
  endfunction

  // The list keeps its numbers unless the window restarts
  function automatic logic ref_grows(delivered_t list, kd_ll_num_t number);
    return list.valid &&
        (ref_near(list, number) || ((number - list.high) < kd_ll_num_t'(LL_WINDOW)));
  endfunction

  function automatic logic ref_full(delivered_t list);
    return &list.used;
  endfunction

  function automatic delivered_t ref_deliver(delivered_t list, kd_ll_num_t number);
    delivered_t result;
    logic [FREE_W-1:0] free;
    free = '0;
    for (int i = DELIVERED - 1; i >= 0; i--) begin
      if (!list.used[i]) free = FREE_W'(i);
    end
    result = list;
    result.valid = 1'b1;
    if (ref_grows(list, number)) begin
      if (!ref_near(list, number)) result.high = number;
      result.used[free] = 1'b1;
      result.numbers[free] = number;
    end else begin
      result.high = number;
      result.used = DELIVERED'(1);
      result.numbers[0] = number;
    end
    return result;
  endfunction

  delivered_t ref_r;
  delivered_t ref_mid;  // after the beat 0 message
  delivered_t ref_nxt;
  logic [SLOTS-1:0] repeat_r;
  logic [SLOTS-1:0] repeat2_r;
  kd_ll_num_t fix_num;
  kd_ll_num_t fix_num2;
  logic fix_has_win;
  logic fix_near;
  logic fix_repeat;
  logic fix_repeat2;
  logic fix_stale;
  logic fix_deliver;
  logic fix_deliver2;
  logic [SLOTS-1:0] num_fixed_r;  // the status corrected the number
  logic [SLOTS-1:0] num2_fixed_r;

  assign fix_num = slot_num_r[fix_slot_r];
  assign fix_num2 = slot_num2_r[fix_slot_r];
  assign fix_near = ref_near(ref_r, fix_num);
  assign fix_has_win = X8 && slot_x8_r[fix_slot_r] && slot_win_type_r[fix_slot_r] &&
      slot_win_r[fix_slot_r];
  assign fix_repeat = slot_ll_r[fix_slot_r] && ref_held(ref_r, fix_num);
  assign fix_deliver = fix_valid && fix_pass && slot_ll_r[fix_slot_r] && !fix_repeat && !fix_stale;
  assign ref_mid = fix_deliver ? ref_deliver(ref_r, fix_num) : ref_r;
  assign fix_repeat2 = fix_has_win && ref_held(ref_mid, fix_num2);
  assign fix_deliver2 = fix_valid && fix_pass && fix_has_win && !fix_repeat2 && !fix_stale;
  assign ref_nxt = fix_deliver2 ? ref_deliver(ref_mid, fix_num2) : ref_mid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      ref_r.valid <= 1'b0;
      ref_r.high  <= '0;
      ref_r.used  <= '0;
    end else begin
      ref_r <= ref_nxt;
    end
    if (fix_valid) begin
      repeat_r[fix_slot_r]  <= fix_repeat || fix_stale;
      repeat2_r[fix_slot_r] <= fix_repeat2 || fix_stale;
    end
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
      if (raw_beat0 && !i_abort) old_link_r[tail_r] <= 1'b0;
    end
  end

  logic [SLOTS-1:0] cb_left_r;  // corrected beat 0 has left
  logic [SLOTS-1:0] cb2_left_r;  // corrected beat 2 has left

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r        <= '0;
      head_r        <= '0;
      cb_second_r   <= 1'b0;
      complete_r    <= '0;
      status_r      <= '0;
      termed_r      <= '0;
      cb_left_r     <= '0;
      cb2_left_r    <= '0;
      cb_ll_count_r <= '0;
    end else begin
      if (raw_last) begin
        tail_r <= tail_r + 1'b1;
        complete_r[tail_r] <= 1'b1;
        status_r[tail_r] <= 1'b0;
        termed_r[tail_r] <= 1'b0;
        cb_left_r[tail_r] <= 1'b0;
        cb2_left_r[tail_r] <= 1'b0;
      end
      if (st_valid) status_r[i_st_slot] <= 1'b1;
      if (fix_valid) termed_r[fix_slot_r] <= 1'b1;
      if (cb_valid) begin
        if (cb_second_r) cb2_left_r[head_r] <= 1'b1;
        else cb_left_r[head_r] <= 1'b1;
        if (cb_second_r || !X8 || !slot_x8_r[head_r]) begin
          head_r <= head_r + 1'b1;
          complete_r[head_r] <= 1'b0;
          cb_second_r <= 1'b0;
        end else begin
          cb_second_r <= 1'b1;
        end
        if (cb_pushes) cb_ll_count_r <= cb_ll_count_r + 1'b1;
      end
    end
    if (raw_last) begin
      slot_meta_r[tail_r]     <= meta_r;
      slot_meta2_r[tail_r]    <= flit_x8 ? meta2_r : '0;
      slot_num_r[tail_r]      <= hdr_num_r;
      slot_num2_r[tail_r]     <= win_num_r;
      slot_ll_r[tail_r]       <= hdr_ll_r;
      slot_x8_r[tail_r]       <= flit_x8;
      slot_win_type_r[tail_r] <= (flit_type != FT_PAYLOAD);
      slot_win_r[tail_r]      <= !win_bad_r;
      slot_crc_r[tail_r]      <= crc_diff;
    end
    if (st_valid) begin
      touched_r[i_st_slot]     <= i_st_touched;
      win_touched_r[i_st_slot] <= i_st_win_touch || i_st_win_fix || (i_st_num2_flip != '0);
      uncorr_r[i_st_slot]      <= i_st_uncorr;
      slot_num_r[i_st_slot]    <= slot_num_r[i_st_slot] ^ i_st_num_flip;
      slot_num2_r[i_st_slot]   <= slot_num2_r[i_st_slot] ^ i_st_num2_flip;
      slot_win_r[i_st_slot]    <= slot_win_r[i_st_slot] ^ i_st_win_fix;
      num_fixed_r[i_st_slot]   <= (i_st_num_flip != '0);
      num2_fixed_r[i_st_slot]  <= (i_st_num2_flip != '0);
    end
    if (fix_valid) pass_r[fix_slot_r] <= fix_pass;
    if (cb_valid && !cb_second_r) cb_tag_r[head_r] <= i_cb_tag;
    if (cb_valid && cb_second_r) cb2_tag_r[head_r] <= i_cb_tag;
  end

  // Status entries for bytes 6 and 7, and with X8 for word 32, bytes 134 and 135 and one more window byte
  always_comb begin
    status = '0;
    status.slot = i_st_slot;
    status.fec = FEC_P16;
    status.uncorrectable = i_st_uncorr;
    status.beat0_touched = i_st_touched;
    status.ll = slot_meta_r[i_st_slot];
    // Even bytes lie in codeword A (entries 0 to 7) and odd bytes in codeword B (entries 8 to 15)
    status.errs[0] = '{valid: i_st_num_flip[7:0] != '0, pos: 8'd6, value: i_st_num_flip[7:0]};
    status.errs[MAX_ERRS/2] = '{
        valid: i_st_num_flip[15:8] != '0,
        pos: 8'd7,
        value: i_st_num_flip[15:8]
    };
    if (X8) begin
      status.errs[1] = '{valid: i_st_win_fix, pos: 8'(WIN_BYTE), value: 8'h01};
      status.errs[2] = '{
          valid: i_st_num2_flip[7:0] != '0,
          pos: 8'(WIN_BYTE + 6),
          value: i_st_num2_flip[7:0]
      };
      status.errs[MAX_ERRS/2+1] = '{
          valid: i_st_num2_flip[15:8] != '0,
          pos: 8'(WIN_BYTE + 7),
          value: i_st_num2_flip[15:8]
      };
      status.errs[3] = '{valid: i_st_win_touch, pos: 8'(WIN_BYTE + 12), value: 8'h01};
    end
    cb_hdr = '0;
    cb_hdr.ftype = FT_PAYLOAD;
    cb_hdr.ll = i_cb_ll;
    cb_win_hdr = i_cb_ll ? LL_WIN_HDR : '0;
    cb_desc = '0;
    cb_desc.tag = i_cb_tag;
    cb_desc.length = LL_LEN_W'(1);
    cb_beat = '0;
    cb_beat[31:0] = cb_second_r ? cb_win_hdr : cb_hdr;
    cb_beat[63:32] = cb_desc;
  end

  // Raw headers carry LL in any type, with a free number, so repeats occur
  kd_hdr_t raw_hdr;
  kd_ll_desc_t raw_desc;
  logic [63:0] raw_low;

  always_comb begin
    raw_hdr = '0;
    raw_hdr.ftype = flit_type;
    raw_hdr.ll = i_raw_ll;
    raw_desc = '0;
    raw_desc.tag = i_raw_tag;
    raw_desc.length = LL_LEN_W'(1);
    raw_desc.number = i_raw_num;
    raw_low = X8 ? {raw_desc, LL_WIN_HDR ^ 32'(i_win_bad)} : '0;
  end

  // JOINER
  logic [SLOTS-1:0] slot_known;
  kd_fec_e [SLOTS-1:0] slot_fec;
  logic [SLOTS-1:0][7:0] slot_flit_num;
  logic [SLOTS-1:0] slot_done;
  logic [SLOTS-1:0] slot_pass;
  logic [LL_TAG_W-1:0] vd_tag;
  kd_llv_reason_e vd_reason;
  logic [LL_TAG_W-1:0] vd2_tag;
  kd_llv_reason_e vd2_reason;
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
      .i_raw_width       (flit_x8 ? WIDTH_X8 : WIDTH_X16),
      .i_raw_low         (raw_low),
      .i_ll_meta2        (X8 ? meta2_r : '0),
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
      .i_beat_idx        (cb_second_r ? WINDOW_BEAT : BEAT_IDX_W'(0)),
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
      .o_vd2_valid       (o_vd2_valid),
      .o_vd2_index       (o_vd2_index),
      .o_vd2_tag         (vd2_tag),
      .o_vd2_reason      (vd2_reason),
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

  assign stale_verdict = (o_vd_valid && stale_r[o_vd_index]) || (o_vd2_valid && stale_r[o_vd2_index]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      if (i_link_down) stale_r <= stale_r | owed_r;
      if (cut) stale_r[meta_r.index] <= 1'b0;
      if (cut2) stale_r[meta2_r.index] <= 1'b0;
      if (o_vd_valid) stale_r[o_vd_index] <= 1'b0;
      if (o_vd2_valid) stale_r[o_vd2_index] <= 1'b0;
      if (tap || tap2) stale_r[next_index_r] <= i_link_down;
    end
  end

  // FINAL COPY MODEL
  // A message owes a final copy when its corrected position holds it, its flit's CRC passed, a
  // correction touched it and it is no repeat. Final copies leave in queue order, beat 0 before the
  // window of a flit, so the copy taken is the first one owed. It is hidden when no speculative copy
  // was emitted for the message.
  logic [SLOTS-1:0] cb_ll_r;
  logic [SLOTS-1:0] cb_win_r;
  logic [SLOTS-1:0] fc_owed_r;
  logic [SLOTS-1:0] fc_owed2_r;
  logic [3:0][RX_SLOT_W:0] fc_order_r;  // window flag and slot
  logic fc_taken;
  logic fc_any_owed;
  logic [RX_SLOT_W-1:0] fc_slot;
  logic fc_win;
  logic joined_emitted;
  logic joined_emitted2;
  logic fix_here;
  logic cb_owes;
  logic cb2_owes;
  kd_ll_meta_t fc_meta;

  assign fc_taken = o_fc_valid && i_fc_ready;
  assign joined_emitted = fix_valid && slot_meta_r[fix_slot_r].emitted;
  assign joined_emitted2 = fix_valid && slot_meta2_r[fix_slot_r].emitted;
  assign fix_here = fix_valid && (fix_slot_r == head_r);
  assign cb_owes = i_cb_ll && touched_r[head_r] &&
      (termed_r[head_r] ? (pass_r[head_r] && !repeat_r[head_r]) :
                          (fix_here && fix_pass && !fix_repeat && !fix_stale));
  assign cb2_owes = cb_pushes && win_touched_r[head_r] &&
      (termed_r[head_r] ? (pass_r[head_r] && !repeat2_r[head_r]) :
                          (fix_here && fix_pass && !fix_repeat2 && !fix_stale));

  always_comb begin
    fc_any_owed = 1'b0;
    fc_slot = '0;
    fc_win = 1'b0;
    for (int k = 3; k >= 0; k--) begin
      if ((3'(k) < cb_ll_count_r) &&
          ((X8 && fc_order_r[k][RX_SLOT_W]) ? fc_owed2_r[fc_order_r[k][RX_SLOT_W-1:0]] :
                                      fc_owed_r[fc_order_r[k][RX_SLOT_W-1:0]])) begin
        fc_any_owed = 1'b1;
        fc_slot = fc_order_r[k][RX_SLOT_W-1:0];
        fc_win = X8 && fc_order_r[k][RX_SLOT_W];
      end
    end
    fc_meta = fc_win ? slot_meta2_r[fc_slot] : slot_meta_r[fc_slot];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_owed_r  <= '0;
      fc_owed2_r <= '0;
    end else begin
      if (cb_valid && !cb_second_r) fc_owed_r[head_r] <= cb_owes;
      if (cb_valid && cb_second_r) fc_owed2_r[head_r] <= cb2_owes;
      if (fix_valid && cb_left_r[fix_slot_r] && cb_ll_r[fix_slot_r] && fix_pass &&
          touched_r[fix_slot_r] && !fix_repeat && !fix_stale) begin
        fc_owed_r[fix_slot_r] <= 1'b1;
      end
      if (fix_valid && cb2_left_r[fix_slot_r] && cb_win_r[fix_slot_r] && fix_pass &&
          win_touched_r[fix_slot_r] && !fix_repeat2 && !fix_stale) begin
        fc_owed2_r[fix_slot_r] <= 1'b1;
      end
      if (fc_taken && !fc_win) fc_owed_r[fc_slot] <= 1'b0;
      if (fc_taken && fc_win) fc_owed2_r[fc_slot] <= 1'b0;
    end
    if (cb_valid && !cb_second_r) cb_ll_r[head_r] <= i_cb_ll;
    if (cb_valid && cb_second_r) cb_win_r[head_r] <= cb_pushes;
    if (cb_valid && cb_pushes) fc_order_r[cb_ll_count_r[1:0]] <= {cb_second_r, head_r};
  end

  // Proof properties are written once in the one-expression form for the solver and once as
  // concurrent assertions for the simulation twin.
`ifdef FORMAL
  // FORMAL FORM (one expression per property)
  logic first_r = 1'b1;
  logic cut_seen_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (cut || cut2) cut_seen_r <= 1'b1;
  end

  u_first_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  // With x8 flits the solver takes message numbers 0 to 3 and corrections of the low two bits. Free
  // numbers took more than five minutes for step 11 alone, and the x16 tasks check the rule with
  // free numbers through the same window functions of the joiner.
  u_x8_numbers :
  assume property (@(posedge i_clk) !X8 || ((i_raw_num < 16'd4) && (i_st_num_flip < 16'd4) &&
                                            (i_st_num2_flip < 16'd4)));

  // A verdict only for a copy that is owed one: emitted, not cut, none given yet
  a_verdict_owed :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd_valid || owed_r[o_vd_index]);
  a_verdict_tag :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd_valid || (vd_tag == tag_r[o_vd_index]));
  a_verdict2_owed :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd2_valid || owed_r[o_vd2_index]);
  a_verdict2_tag :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd2_valid || (vd2_tag == tag_r[o_vd2_index]));
  // Every joined flit with an emitted copy gives that copy its verdict, and no other flit gives one
  a_verdict_at_join :
  assert property (@(posedge i_clk) !i_rst_n || !joined_emitted ||
                   (o_vd_valid && (o_vd_index == slot_meta_r[fix_slot_r].index)));
  a_verdict_only_at_join :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd_valid || joined_emitted);
  a_verdict2_at_join :
  assert property (@(posedge i_clk) !i_rst_n || !joined_emitted2 ||
                   (o_vd2_valid && (o_vd2_index == slot_meta2_r[fix_slot_r].index)));
  a_verdict2_only_at_join :
  assert property (@(posedge i_clk) !i_rst_n || !o_vd2_valid || joined_emitted2);
  // A passing repeat or flit of the previous link is aborted, and nothing else is aborted at the join
  a_repeat_aborted :
  assert property (@(posedge i_clk) !i_rst_n || !joined_emitted ||
                   ((vd_reason == LLV_ABORTED) == (fix_pass && (fix_repeat || fix_stale))));
  a_repeat2_aborted :
  assert property (@(posedge i_clk) !i_rst_n || !joined_emitted2 ||
                   ((vd2_reason == LLV_ABORTED) == (fix_pass && (fix_repeat2 || fix_stale))));
  // The model never runs out of room for delivered numbers
  a_model_room :
  assert property (@(posedge i_clk) !i_rst_n || !((fix_deliver && ref_grows(
      ref_r, fix_num
  ) && ref_full(
      ref_r
  )) || (fix_deliver2 && ref_grows(
      ref_mid, fix_num2
  ) && ref_full(
      ref_mid
  ))));
  // One final copy per message that owes one, hidden exactly when no copy was emitted
  a_final_owed :
  assert property (@(posedge i_clk) !i_rst_n || !fc_taken || fc_any_owed);
  a_final_hidden :
  assert property (@(posedge i_clk) !i_rst_n || !fc_taken || (o_fc_hidden == !fc_meta.emitted));
  a_final_index :
  assert property (@(posedge i_clk) !i_rst_n || !fc_taken || o_fc_hidden || (fc_index == fc_meta.index));
  a_final_tag :
  assert property (@(posedge i_clk) !i_rst_n || !fc_taken ||
                   (fc_tag == (fc_win ? cb2_tag_r[fc_slot] : cb_tag_r[fc_slot])));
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
  cover property (@(posedge i_clk) i_rst_n && fix_deliver && ref_r.valid && !fix_near &&
                  ((ref_r.high - fix_num) < kd_ll_num_t'(16'h8000)));
  // The window positions of x8 flits
  c_window_cut :
  cover property (@(posedge i_clk) i_rst_n && cut2);
  c_window_both_verdicts :
  cover property (@(posedge i_clk) i_rst_n && o_vd_valid && o_vd2_valid);
  c_window_repeat :
  cover property (@(posedge i_clk) i_rst_n && o_vd2_valid && (vd2_reason == LLV_ABORTED) && !fix_stale);
  c_window_repeat_of_beat0 :
  cover property (@(posedge i_clk) i_rst_n && o_vd2_valid && (vd2_reason == LLV_ABORTED) &&
                  !fix_stale && fix_deliver && (fix_num2 == fix_num));
  c_window_repeat_corrected_number :
  cover property (@(posedge i_clk) i_rst_n && o_vd2_valid && (vd2_reason == LLV_ABORTED) &&
                  !fix_stale && num2_fixed_r[fix_slot_r]);
  c_window_final :
  cover property (@(posedge i_clk) i_rst_n && fc_taken && fc_win && !o_fc_hidden);
  c_window_hidden_final :
  cover property (@(posedge i_clk) i_rst_n && fc_taken && fc_win && o_fc_hidden);
`else
  // CONCURRENT FORM (simulation)
  a_verdict_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd_valid |-> owed_r[o_vd_index]);
  a_verdict_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd_valid |-> vd_tag == tag_r[o_vd_index]);
  a_verdict2_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd2_valid |-> owed_r[o_vd2_index]);
  a_verdict2_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_vd2_valid |-> vd2_tag == tag_r[o_vd2_index]);
  a_verdict_at_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   joined_emitted |-> o_vd_valid && (o_vd_index == slot_meta_r[fix_slot_r].index));
  a_verdict_only_at_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd_valid |-> joined_emitted);
  a_verdict2_at_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   joined_emitted2 |-> o_vd2_valid && (o_vd2_index == slot_meta2_r[fix_slot_r].index));
  a_verdict2_only_at_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vd2_valid |-> joined_emitted2);
  a_repeat_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   joined_emitted |-> (vd_reason == LLV_ABORTED) == (fix_pass && (fix_repeat || fix_stale)));
  a_repeat2_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   joined_emitted2 |-> (vd2_reason == LLV_ABORTED) == (fix_pass && (fix_repeat2 || fix_stale)));
  a_model_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((fix_deliver && ref_grows(
      ref_r, fix_num
  ) && ref_full(
      ref_r
  )) || (fix_deliver2 && ref_grows(
      ref_mid, fix_num2
  ) && ref_full(
      ref_mid
  ))));
  a_final_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fc_taken |-> fc_any_owed);
  a_final_hidden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fc_taken |-> o_fc_hidden == !fc_meta.emitted);
  a_final_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fc_taken && !o_fc_hidden |-> fc_index == fc_meta.index);
  a_final_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fc_taken |-> fc_tag == (fc_win ? cb2_tag_r[fc_slot] : cb_tag_r[fc_slot]));
  a_drained_no_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_verdict |-> !o_drained);
`endif

endmodule
