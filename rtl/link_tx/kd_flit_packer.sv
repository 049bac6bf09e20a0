// Flit slot engine: decides each slot's flit, builds headers, LL, control and replay beats, and drives the beats out.
module kd_flit_packer
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // link control
    input  logic     i_tx_en,
    input  logic     i_init,
    input  logic     i_abort,
    input  kd_mode_t i_mode,
    input  logic     i_sw_req,
    input  kd_mode_t i_sw_mode,
    output logic     o_sw_done,
    output kd_mode_t o_tx_mode,

    input logic [31:0] i_wrr_weights,

    // class queues
    input  kd_txq_t      [NUM_CLASSES-1:0]                i_win,
    output logic         [NUM_CLASSES-1:0][          4:0] o_take,      // words, ahead of o_take_en
    output logic                                          o_take_en,
    output logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] o_plan_msg,
    output logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] o_sent_msg,
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc0,
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc1,

    // LL holding register
    input  logic                i_link_down,
    input  logic                i_ll_valid,
    input  logic [    LL_W-1:0] i_ll_data,
    input  logic [LL_TAG_W-1:0] i_ll_tag,
    input  logic [LL_LEN_W-1:0] i_ll_len,
    output logic                o_ll_take,
    output logic                o_ll_block,
    output logic                o_ll_drop,  // a held window message dropped at a link-down

    // receive side
    input  logic                                 i_peer_credit_valid,
    input  logic [            2:0]               i_peer_credit_class,
    input  logic [   CREDIT_W-1:0]               i_peer_credit_count,
    input  logic [      ACK_W-1:0]               i_local_ack,
    input  logic                                 i_local_ack_valid,
    input  logic                                 i_nak_pending,
    output logic                                 o_nak_sent,
    input  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] i_freed_count,

    // replay buffer and sequence
    input  kd_seq_t                   i_next_seq,
    input  kd_seq_t                   i_last_acked,
    input  logic                      i_hold_new,
    input  logic                      i_rp_valid,
    input  kd_seq_t                   i_rp_seq,
    input  logic                      i_rp_ll,
    input  logic     [WORD_IDX_W-1:0] i_rp_end,
    output logic                      o_rp_take,
    output logic                      o_rp_rd_en,
    output kd_seq_t                   o_rp_rd_seq,
    output logic     [BEAT_IDX_W-1:0] o_rp_rd_beat,
    input  kd_beat_t                  i_rp_data,
    output logic                      o_new_valid,
    output logic     [WORD_IDX_W-1:0] o_new_end,
    output logic                      o_new_ll,
    output logic                      o_st_valid,
    output kd_seq_t                   o_st_seq,
    output logic     [BEAT_IDX_W-1:0] o_st_idx,
    output kd_beat_t                  o_st_data,

    // beats to the encoder
    output logic                       o_beat_valid,
    output kd_beat_t                   o_beat,
    output logic      [BEAT_IDX_W-1:0] o_beat_idx,
    output kd_fec_e                    o_fec,
    output kd_width_e                  o_width
);

  localparam int unsigned SEQ_WINDOW = REPLAY_FLITS;
  localparam logic [ACK_W-1:0] NO_ACK = '1;  // low bits of sequence 1023, the value before 0
  localparam int unsigned ROTATE_W = $clog2(BEAT_WORDS);
  localparam int unsigned DIGIT_W = 2;
  localparam int unsigned RADIX = 1 << DIGIT_W;
  localparam int unsigned ROTATE_DIGITS = ROTATE_W / DIGIT_W;
  localparam logic [WORD_IDX_W-1:0] FIRST_HALF_END = WORD_IDX_W'(SPLIT_WORD - 1);
  localparam logic [WORD_IDX_W-1:0] WIN_END = WORD_IDX_W'(SPLIT_WORD + WIN_WORDS);

  typedef struct packed {
    kd_flit_kind_e         kind;
    logic                  payload;
    logic                  ll;
    kd_seq_t               seq;
    logic [WORD_IDX_W-1:0] pack_end;
    logic [WORD_IDX_W-1:0] bulk_end;
    kd_mode_t              mode;
    logic [1:0]            ctrl_index;
    kd_mode_t              ctrl_mode;
    logic                  rp_ll;
    logic [WORD_IDX_W-1:0] rp_end;
    logic                  split;   // payload planned in two halves at x8
    logic                  half2;   // its second half was planned
    logic                  win;     // the LL window in beat 2 carries a message
    logic                  cut;
  } flit_t;

  typedef enum logic [1:0] {
    SW_IDLE  = 2'd0,
    SW_WAIT  = 2'd1,  // stored flits packed for more space than the target still unacked
    SW_CTRL  = 2'd2,
    SW_COUNT = 2'd3
  } sw_state_e;

  function automatic logic [WORD_IDX_W-1:0] min_end(input kd_fec_e a, input kd_fec_e b);
    logic [WORD_IDX_W-1:0] end_a;
    logic [WORD_IDX_W-1:0] end_b;
    end_a = bulk_end_word(a);
    end_b = bulk_end_word(b);
    return (end_a < end_b) ? end_a : end_b;
  endfunction

  // SLOT ENGINE
  logic slot_on_r;
  logic [2:0] phase_r;
  logic [2:0] slot_last_r;
  logic up_r;  // flits have been flowing since the last start
  kd_mode_t tx_mode_r;
  flit_t cur_flit_r;
  logic reserved_r;  // this slot belongs to a flit that cannot carry LL
  logic abort_r;
  logic dec;

  // The decision takes the abort a cycle late, to keep the unit input off the path into the class
  // queues. That is safe because the abort comes with tx_en low and tx_en stays low in the next
  // cycle (see the assertions), so no flit can be decided in either cycle. The flit in flight is
  // still cut by the abort of its own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) abort_r <= 1'b0;
    else abort_r <= i_abort;
  end

  assign dec = !slot_on_r && i_tx_en && !abort_r;

  // MODE SWITCH
  sw_state_e sw_state_r;
  kd_mode_t sw_target_r;
  kd_seq_t sw_seq_r;
  logic [1:0] ctrl_index_r;
  logic [4:0] sw_count_r;
  logic switch_now;
  logic big_acked;
  kd_seq_t big_distance;
  kd_mode_t mode_now;

  assign switch_now = up_r && (sw_state_r == SW_COUNT) && (sw_count_r == 5'd0);
  assign mode_now = !up_r ? i_mode : (switch_now ? sw_target_r : tx_mode_r);
  logic big_plan;
  logic plan_open;
  logic plan_x8;
  logic [WORD_IDX_W-1:0] plan_end;

  assign big_distance = sw_seq_r - i_last_acked;
  assign big_acked = (big_distance == '0) || (big_distance > kd_seq_t'(SEQ_WINDOW));
  assign big_plan = plan_open && (plan_end > min_end(tx_mode_r.fec, sw_target_r.fec));

  // HELD WINDOW MESSAGE
  // A message taken by the window stays in the capture registers until its beat has left the
  // packer. When an abort stops that beat, the message is offered again ahead of the holding
  // register after the retrain, with its own number, so that it is neither lost nor numbered twice.
  logic held_r;
  logic ll_valid;  // a held message or the holding register

  assign ll_valid = held_r || i_ll_valid;

  // SLOT DECISION
  flit_t dec_flit;
  logic take_ll;
  logic reserve_nxt;
  logic plan_ready;
  logic plan_ready_ll;
  logic [WORD_IDX_W-1:0] pack_end_now;
  logic ctrl_due;

  assign ctrl_due = up_r && (sw_state_r == SW_CTRL);
  assign pack_end_now = (up_r && sw_state_r != SW_IDLE && !switch_now) ? min_end(
      tx_mode_r.fec, sw_target_r.fec
  ) : bulk_end_word(
      mode_now.fec
  );

  always_comb begin
    dec_flit = '0;
    reserve_nxt = 1'b0;
    dec_flit.mode = mode_now;
    dec_flit.bulk_end = bulk_end_word(mode_now.fec);
    dec_flit.pack_end = bulk_end_word(mode_now.fec);
    dec_flit.ctrl_index = ctrl_index_r;
    dec_flit.ctrl_mode = sw_target_r;
    dec_flit.rp_ll = i_rp_ll;
    dec_flit.rp_end = i_rp_end;
    if (ctrl_due) begin
      if (ll_valid && !reserved_r) begin
        dec_flit.kind = FK_LL_ONLY;
        reserve_nxt   = 1'b1;
      end else begin
        dec_flit.kind = FK_CONTROL;
        reserve_nxt   = (ctrl_index_r != 2'(CTRL_FLITS - 1));
      end
    end else if (i_rp_valid) begin
      if (!i_rp_ll && ll_valid && !reserved_r) begin
        dec_flit.kind = FK_LL_ONLY;
        reserve_nxt   = 1'b1;
      end else begin
        dec_flit.kind = FK_REPLAY;
        dec_flit.seq  = i_rp_seq;
      end
    end else begin
      dec_flit.kind = FK_NEW;
    end
    take_ll = ll_valid && (dec_flit.kind == FK_NEW || dec_flit.kind == FK_LL_ONLY ||
                             (dec_flit.kind == FK_REPLAY && i_rp_ll));
    dec_flit.ll = take_ll;
    dec_flit.payload = (dec_flit.kind == FK_NEW) && !i_hold_new && (take_ll ? plan_ready_ll : plan_ready);
    if (dec_flit.payload) begin
      dec_flit.seq = i_next_seq;
      dec_flit.pack_end = plan_end;
      dec_flit.split = plan_x8 && (mode_now.width == WIDTH_X8);
      // the first half of an x8 plan sent at x16 ends at word 31, and the rest is padded
      if (plan_x8 && (mode_now.width == WIDTH_X16)) dec_flit.pack_end = FIRST_HALF_END;
    end
  end

  // SECOND HALF DECISION
  // At x8 the window in beat 2 is decided at phase 4, from the holding register at that cycle.
  // Flits of the x8 format (split payload, idle, inserted and control flits) have one. A cut flit
  // takes no message.
  logic dec2;
  logic win_ok;
  logic take_win;
  logic plan_ready2;

  assign dec2 = slot_on_r && (cur_flit_r.mode.width == WIDTH_X8) && (phase_r == 3'(2 * WIN_BEAT));

  function automatic logic has_window(input kd_flit_kind_e kind, input logic payload, input logic split);
    case (kind)
      FK_NEW: return split || !payload;
      FK_LL_ONLY, FK_CONTROL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign win_ok = has_window(cur_flit_r.kind, cur_flit_r.payload, cur_flit_r.split);

  // An x8 slot without a window (a replayed flit, or an x16 plan sent at x8) holds LL input off
  // until phase 3, so that a message accepted in it waits at most 3 cycles for the next beat 0
  logic no_win_dec;
  logic no_win_hold;

  assign no_win_dec = (mode_now.width == WIDTH_X8) && !has_window(dec_flit.kind, dec_flit.payload, dec_flit.split);
  assign no_win_hold = slot_on_r && (cur_flit_r.mode.width == WIDTH_X8) && !win_ok &&
      (phase_r < 3'(2 * WIN_BEAT));

  assign o_ll_block = dec ? (reserve_nxt || no_win_dec) : ((up_r && reserved_r) || no_win_hold);
  assign take_win = dec2 && win_ok && ll_valid && !cur_flit_r.cut && !i_abort;

  logic ll_take;

  assign ll_take = (dec && take_ll) || take_win;
  assign o_ll_take = ll_take && !held_r;
  assign o_rp_take = dec && (dec_flit.kind == FK_REPLAY);
  assign o_new_valid = dec && dec_flit.payload;
  assign o_new_end = plan_end;
  assign o_new_ll = take_ll;

  // PLAN STAGE
  logic p_valid;
  logic [BEAT_IDX_W-1:0] p_beat;
  flit_t p_flit;
  logic step2;

  assign step2 = (cur_flit_r.mode.width == WIDTH_X8);
  always_comb begin
    p_flit = dec ? dec_flit : cur_flit_r;
    if (dec2) begin
      p_flit.win   = take_win;
      p_flit.half2 = cur_flit_r.split && plan_ready2;
    end
  end
  // Beat selects come from the slot state alone; tx_en only qualifies the decision at the end
  always_comb begin
    if (slot_on_r) begin
      p_valid = step2 ? !phase_r[0] : (phase_r < 3'd4);
      p_beat  = step2 ? phase_r[2:1] : phase_r[1:0];
    end else begin
      p_valid = dec;
      p_beat  = 2'd0;
    end
  end

  kd_plan_beat_t [FLIT_BEATS-1:0] plan;
  kd_plan_beat_t [FLIT_BEATS-1:0] plan_ll;

  kd_pack_plan u_plan (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init             (i_init),
      .o_plan_msg         (o_plan_msg),
      .o_sent_msg         (o_sent_msg),
      .i_desc0            (i_desc0),
      .i_desc1            (i_desc1),
      .i_peer_credit_valid(i_peer_credit_valid),
      .i_peer_credit_class(i_peer_credit_class),
      .i_peer_credit_count(i_peer_credit_count),
      .i_wrr_weights      (i_wrr_weights),
      .i_plan_en          (i_tx_en),
      .i_pack_end         (pack_end_now),
      .i_pack_x8          (mode_now.width == WIDTH_X8),
      .i_consume          (o_new_valid),
      .i_consume_ll       (take_ll),
      .i_consume_x8       (mode_now.width == WIDTH_X8),
      .i_consume2         (dec2 && cur_flit_r.split),
      .i_consume2_ll      (take_win),
      .o_ready            (plan_ready),
      .o_ready_ll         (plan_ready_ll),
      .o_ready2           (plan_ready2),
      .o_plan_x8          (plan_x8),
      .o_plan_open        (plan_open),
      .o_plan_end         (plan_end),
      .o_plan             (plan),
      .o_plan_ll          (plan_ll)
  );

  assign o_rp_rd_en   = p_valid && (p_flit.kind == FK_REPLAY);
  assign o_rp_rd_seq  = p_flit.seq;
  assign o_rp_rd_beat = p_beat;

  // Beat of the plan taken by this flit; beat 0 of a flit with LL has no bulk, and neither has
  // beat 2 of a split flit with a message in its window. A split flit takes the plan of each half
  // in turn.
  kd_plan_beat_t plan_sel;
  logic plan_use;
  logic use_cur;  // a later beat of the flit in its slot takes the plan
  logic use_dec;  // beat 0 of a flit decided now would take it
  logic [BEAT_IDX_W-1:0] plan_idx;
  logic plan_ll_half;  // the half of this beat carries LL in its first beat
  logic second_half;

  assign second_half = p_flit.split && p_beat[1];
  assign plan_idx = p_flit.split ? {1'b0, p_beat[0]} : p_beat;
  assign plan_ll_half = second_half ? p_flit.win : cur_flit_r.ll;
  assign plan_sel = slot_on_r ? (plan_ll_half ? plan_ll[plan_idx] : plan[plan_idx]) : plan[0];
  assign use_cur = slot_on_r && p_valid && (cur_flit_r.kind == FK_NEW) && cur_flit_r.payload &&
      plan_sel.valid && !(plan_ll_half && plan_idx == 2'd0) && (!second_half || p_flit.half2) &&
      !(!p_flit.split && p_flit.pack_end < 6'(SPLIT_WORD) && p_beat[1]);
  assign use_dec = (dec_flit.kind == FK_NEW) && dec_flit.payload && plan[0].valid && !dec_flit.ll;
  assign plan_use = use_cur || (dec && use_dec);

  // Take amount from the slot state alone
  // The queues compute their next state from the amount while the decision settles, and the
  // decision (o_take_en) only picks held or taken state at their registers. The half with LL in a
  // window decided now never takes bulk in its beat 0, so the amount can use the registered flag.
  logic [BEAT_IDX_W-1:0] take_beat;
  logic [BEAT_IDX_W-1:0] take_idx;
  logic take_ll_half;

  assign take_beat = step2 ? phase_r[2:1] : phase_r[1:0];
  assign take_idx = cur_flit_r.split ? {1'b0, take_beat[0]} : take_beat;
  assign take_ll_half = (cur_flit_r.split && take_beat[1]) ? cur_flit_r.win : cur_flit_r.ll;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (slot_on_r) o_take[c] = take_ll_half ? plan_ll[take_idx].take[c] : plan[take_idx].take[c];
      else o_take[c] = plan[0].take[c];
    end
  end

  assign o_take_en = plan_use;

  // SLOT ENGINE STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_on_r   <= 1'b0;
      phase_r     <= '0;
      slot_last_r <= '0;
      up_r        <= 1'b0;
      tx_mode_r   <= '0;
      cur_flit_r  <= '0;
      reserved_r  <= 1'b0;
    end else begin
      if (dec) begin
        slot_on_r   <= 1'b1;
        phase_r     <= 3'd1;
        slot_last_r <= (mode_now.width == WIDTH_X8) ? 3'd7 : 3'd3;
        up_r        <= 1'b1;
        tx_mode_r   <= mode_now;
        cur_flit_r  <= dec_flit;
        reserved_r  <= reserve_nxt;
      end else if (slot_on_r) begin
        phase_r <= phase_r + 3'd1;
        if (phase_r == slot_last_r) slot_on_r <= 1'b0;
        if (dec2) begin
          cur_flit_r.win   <= take_win;
          cur_flit_r.half2 <= cur_flit_r.split && plan_ready2;
        end
      end
      if (!slot_on_r && !dec && !i_tx_en) begin
        up_r <= 1'b0;
        reserved_r <= 1'b0;
      end
      if (i_abort) begin
        cur_flit_r.cut <= 1'b1;
        reserved_r <= 1'b0;
      end
    end
  end

  // SWITCH STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_state_r   <= SW_IDLE;
      sw_target_r  <= '0;
      sw_seq_r     <= '0;
      ctrl_index_r <= '0;
      sw_count_r   <= '0;
      o_sw_done    <= 1'b0;
    end else begin
      o_sw_done <= 1'b0;
      case (sw_state_r)
        SW_IDLE: begin
          if (i_sw_req && up_r) begin
            sw_target_r  <= i_sw_mode;
            // a flit decided in the request cycle is not yet in the drain, so count it
            sw_seq_r     <= o_new_valid ? i_next_seq : i_next_seq - kd_seq_t'(1);
            ctrl_index_r <= '0;
            if (bulk_end_word(i_sw_mode.fec) < bulk_end_word(tx_mode_r.fec)) sw_state_r <= SW_WAIT;
            else sw_state_r <= SW_CTRL;
          end
        end
        SW_WAIT: begin
          // a plan made before the agreement may still leave packed for the larger space
          if (o_new_valid && plan_end > pack_end_now) sw_seq_r <= i_next_seq;
          else if (big_acked && !big_plan) sw_state_r <= SW_CTRL;
        end
        SW_CTRL: begin
          if (dec && dec_flit.kind == FK_CONTROL) begin
            ctrl_index_r <= ctrl_index_r + 2'd1;
            if (ctrl_index_r == 2'(CTRL_FLITS - 1)) begin
              sw_state_r <= SW_COUNT;
              sw_count_r <= 5'(SWITCH_SLOTS - CTRL_FLITS);
            end
          end
        end
        default: begin
          if (dec) begin
            if (switch_now) begin
              sw_state_r <= SW_IDLE;
              o_sw_done  <= 1'b1;
            end else begin
              sw_count_r <= sw_count_r - 5'd1;
            end
          end
        end
      endcase
      if (i_abort || i_init) sw_state_r <= SW_IDLE;
    end
  end

  assign o_tx_mode = tx_mode_r;

  // LL CAPTURE
  logic [LL_W-1:0] ll_data_r;
  logic [LL_TAG_W-1:0] ll_tag_r;
  logic [LL_LEN_W-1:0] ll_len_r;
  kd_ll_num_t ll_num_r;
  kd_ll_num_t ll_count_r;  // number of the next message placed

  // Link-up restarts the numbers and a retrain keeps them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ll_count_r <= '0;
    else if (i_init) ll_count_r <= '0;
    else if (o_ll_take) ll_count_r <= ll_count_r + 1'b1;
  end

  // A held message is taken again from the capture registers
  always_ff @(posedge i_clk) begin
    if (o_ll_take) begin
      ll_data_r <= i_ll_data;
      ll_tag_r  <= i_ll_tag;
      ll_len_r  <= i_ll_len;
      ll_num_r  <= ll_count_r;
    end
  end

  // ASSEMBLY STAGE
  logic a_valid_r;
  logic [BEAT_IDX_W-1:0] a_beat_r;
  flit_t a_flit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_beat_r  <= '0;
      a_flit_r  <= '0;
    end else begin
      a_valid_r <= p_valid;
      a_beat_r  <= p_beat;
      a_flit_r  <= p_flit;
      if (i_abort) a_flit_r.cut <= 1'b1;
    end
  end

  // Source of every bulk word, worked out from the plan a cycle ahead
  typedef enum logic [2:0] {
    WS_ZERO  = 3'd0,
    WS_CONT  = 3'd1,
    WS_HDR1  = 3'd2,
    WS_DATA1 = 3'd3,
    WS_HDR2  = 3'd4,
    WS_DATA2 = 3'd5
  } word_src_e;

  typedef logic [ROTATE_W-1:0] rotate_t;
  typedef logic [ROTATE_DIGITS-1:0][RADIX-1:0] rotate_sel_t;  // one-hot per base-4 digit

  word_src_e [BEAT_WORDS-1:0] src_kind;
  word_src_e [BEAT_WORDS-1:0] src_kind_r;
  rotate_t cont_shift;
  rotate_t seg1_shift;
  rotate_t seg2_shift;
  rotate_sel_t cont_rotate_r;
  rotate_sel_t seg1_rotate_r;
  rotate_sel_t seg2_rotate_r;
  kd_seg_hdr_t hdr1_r;
  kd_seg_hdr_t hdr2_r;

  always_comb begin
    for (int i = 0; i < BEAT_WORDS; i++) begin
      src_kind[i] = WS_ZERO;
      if (plan_use) begin
        if (5'(i) >= 5'(plan_sel.first) && 5'(i) < 5'(plan_sel.first) + plan_sel.cont_words) begin
          src_kind[i] = WS_CONT;
        end
        if (plan_sel.s1_valid) begin
          if (4'(i) == plan_sel.s1_pos) begin
            src_kind[i] = WS_HDR1;
          end else if (plan_sel.s1_bulk && 5'(i) > 5'(plan_sel.s1_pos) &&
                       5'(i) <= 5'(plan_sel.s1_pos) + plan_sel.s1_words) begin
            src_kind[i] = WS_DATA1;
          end
        end
        if (plan_sel.s2_valid) begin
          if (4'(i) == plan_sel.s2_pos) begin
            src_kind[i] = WS_HDR2;
          end else if (plan_sel.s2_bulk && 5'(i) > 5'(plan_sel.s2_pos) &&
                       5'(i) <= 5'(plan_sel.s2_pos) + plan_sel.s2_words) begin
            src_kind[i] = WS_DATA2;
          end
        end
      end
    end
  end

  // A window word moves up by the same amount as every other word of its fragment
  function automatic rotate_sel_t rotate_select(input rotate_t shift);
    rotate_sel_t sel;
    for (int d = 0; d < ROTATE_DIGITS; d++) begin
      for (int k = 0; k < RADIX; k++) sel[d][k] = (shift[DIGIT_W*d+:DIGIT_W] == DIGIT_W'(k));
    end
    return sel;
  endfunction

  assign cont_shift = plan_sel.first;
  assign seg1_shift = plan_sel.s1_pos + rotate_t'(1) - rotate_t'(plan_sel.s1_base);
  assign seg2_shift = plan_sel.s2_pos + rotate_t'(1) - rotate_t'(plan_sel.s2_base);

  always_ff @(posedge i_clk) begin
    src_kind_r    <= src_kind;
    cont_rotate_r <= rotate_select(cont_shift);
    seg1_rotate_r <= rotate_select(seg1_shift);
    seg2_rotate_r <= rotate_select(seg2_shift);
    hdr1_r        <= plan_sel.s1_hdr;
    hdr2_r        <= plan_sel.s2_hdr;
  end

  // Class selects of the three fragments, one copy per window word to keep each net small
  logic [BEAT_WORDS-1:0][NUM_CLASSES-1:0] cont_sel_r;
  logic [BEAT_WORDS-1:0][NUM_CLASSES-1:0] seg1_sel_r;
  logic [BEAT_WORDS-1:0][NUM_CLASSES-1:0] seg2_sel_r;

  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_sel
    (* keep *)
    always_ff @(posedge i_clk) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cont_sel_r[w][c] <= (plan_sel.cont_cls == 3'(c));
        seg1_sel_r[w][c] <= (plan_sel.s1_cls == 3'(c));
        seg2_sel_r[w][c] <= (plan_sel.s2_cls == 3'(c));
      end
    end
  end

  logic stored_split;  // the stored flit of a replay has type 3
  logic stored_split_r;
  logic stored_win;  // its word 32 is a window header

  // Header word
  logic [2:0] credit_class;
  logic [CREDIT_W-1:0] credit_count;
  logic header_out;
  kd_hdr_t header;

  assign header_out = a_valid_r && (a_beat_r == 2'd0) && !a_flit_r.cut;

  kd_credit_report u_credit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_freed_count(i_freed_count),
      .i_report     (header_out),
      .o_class      (credit_class),
      .o_count      (credit_count)
  );

  always_comb begin
    header = '0;
    case (a_flit_r.kind)
      FK_NEW: header.ftype = a_flit_r.payload ? (a_flit_r.split ? FT_SPLIT : FT_PAYLOAD) : FT_IDLE;
      FK_CONTROL: header.ftype = FT_CONTROL;
      FK_REPLAY: header.ftype = stored_split ? FT_SPLIT : FT_PAYLOAD;
      default: header.ftype = FT_IDLE;
    endcase
    header.ll = a_flit_r.ll;
    header.seq = (header.ftype == FT_PAYLOAD || header.ftype == FT_SPLIT) ? a_flit_r.seq : '0;
    header.ack = i_local_ack_valid ? i_local_ack : NO_ACK;
    header.nak = i_nak_pending;
    header.credit_class = credit_class;
    header.credit_count = credit_count;
  end

  assign o_nak_sent = header_out && i_nak_pending;

  function automatic kd_word_t null_word(input logic [WORD_IDX_W-1:0] words);
    kd_seg_hdr_t h;
    h = '0;
    h.kind = SK_NULL;
    h.length = 8'(words);
    return kd_word_t'(h);
  endfunction

  // Bulk words
  typedef logic [BEAT_WORDS-1:0][31:0] words_t;

  words_t bulk_words;
  words_t cont_src;
  words_t seg1_src;
  words_t seg2_src;

  always_comb begin
    cont_src = '0;
    seg1_src = '0;
    seg2_src = '0;
    for (int w = 0; w < BEAT_WORDS; w++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cont_src[w] = cont_src[w] | ({32{cont_sel_r[w][c]}} & i_win[c].data[32*w+:32]);
        seg1_src[w] = seg1_src[w] | ({32{seg1_sel_r[w][c]}} & i_win[c].data[32*w+:32]);
        seg2_src[w] = seg2_src[w] | ({32{seg2_sel_r[w][c]}} & i_win[c].data[32*w+:32]);
      end
    end
  end

  // Word i of the result is word i - shift of the source, in two one-hot 4:1 stages
  function automatic words_t rotate_words(input words_t words, input rotate_sel_t sel);
    words_t stage;
    stage = words;
    for (int d = 0; d < ROTATE_DIGITS; d++) begin
      words_t moved;
      moved = '0;
      for (int i = 0; i < BEAT_WORDS; i++) begin
        for (int k = 0; k < RADIX; k++) begin
          moved[i] = moved[i] | ({32{sel[d][k]}} & stage[rotate_t'(i-(k<<(DIGIT_W*d)))]);
        end
      end
      stage = moved;
    end
    return stage;
  endfunction

  words_t cont_rot;
  words_t seg1_rot;
  words_t seg2_rot;

  assign cont_rot = rotate_words(cont_src, cont_rotate_r);
  assign seg1_rot = rotate_words(seg1_src, seg1_rotate_r);
  assign seg2_rot = rotate_words(seg2_src, seg2_rotate_r);

  always_comb begin
    for (int i = 0; i < BEAT_WORDS; i++) begin
      case (src_kind_r[i])
        WS_CONT:  bulk_words[i] = cont_rot[i];
        WS_HDR1:  bulk_words[i] = kd_word_t'(hdr1_r);
        WS_DATA1: bulk_words[i] = seg1_rot[i];
        WS_HDR2:  bulk_words[i] = kd_word_t'(hdr2_r);
        WS_DATA2: bulk_words[i] = seg2_rot[i];
        default:  bulk_words[i] = '0;
      endcase
    end
  end

  // Beat assembly
  words_t beat_words;
  words_t ll_words;
  words_t stored_words;
  words_t win_words;
  kd_ll_desc_t ll_desc;
  kd_ctrl_word_t ctrl_word;
  kd_seg_hdr_t ctrl_hdr;
  logic [WORD_IDX_W-1:0] flit_base;
  logic [WORD_IDX_W-1:0] fill_end;  // last word with content before the end pad

  assign flit_base = {a_beat_r, 4'd0};
  assign stored_words = i_rp_data;

  // Replay of a split flit
  // The type comes from the stored header, and the window of the stored beat 2 is sent empty,
  // because LL content is never replayed.
  assign stored_split = (a_beat_r == 2'd0) ? (stored_words[0][1:0] == FT_SPLIT) : stored_split_r;
  assign stored_win = (stored_words[0][3:0] == SK_LL_WIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stored_split_r <= 1'b0;
    else if (a_valid_r && a_beat_r == 2'd0) stored_split_r <= stored_split;
  end

  always_comb begin
    ll_desc = '0;
    ll_desc.tag = ll_tag_r;
    ll_desc.length = ll_len_r;
    ll_desc.number = ll_num_r;
    ll_words = '0;
    ll_words[1] = kd_word_t'(ll_desc);
    for (int j = 2; j < BEAT_WORDS; j++) ll_words[j] = ll_data_r[32*(j-2)+:32];
    win_words = ll_words;
    win_words[0] = kd_word_t'(LL_WIN_HDR);
  end

  always_comb begin
    ctrl_word = '0;
    ctrl_word.mode = a_flit_r.ctrl_mode;
    ctrl_word.index = a_flit_r.ctrl_index;
    ctrl_word.slots_left = 8'(SWITCH_SLOTS) - 8'(a_flit_r.ctrl_index);
    ctrl_hdr = '0;
    ctrl_hdr.kind = SK_CONTROL;
    ctrl_hdr.length = 8'd4;
  end

  // Flits without bulk at x8 keep the boundary at word 32, so that beat 2 can carry the window
  logic x8_format;
  logic [WORD_IDX_W-1:0] first_end;  // last word of the first part of a flit without bulk

  assign x8_format = (a_flit_r.mode.width == WIDTH_X8);
  assign first_end = x8_format ? FIRST_HALF_END : a_flit_r.bulk_end;

  always_comb begin
    beat_words = '0;
    fill_end   = a_flit_r.bulk_end;
    case (a_flit_r.kind)
      FK_NEW: begin
        if (a_flit_r.payload) begin
          beat_words = bulk_words;
          fill_end   = a_flit_r.pack_end;
          // a second half that was never planned is padded from word 32
          if (a_flit_r.split && !a_flit_r.half2 && a_beat_r[1]) fill_end = FIRST_HALF_END;
        end
        if (a_beat_r == 2'd0) begin
          if (a_flit_r.ll) beat_words = ll_words;
          else if (!a_flit_r.payload) beat_words[1] = null_word(first_end - 6'd1);
        end
        if (a_beat_r == 2'd1 && a_flit_r.ll && !a_flit_r.payload) begin
          beat_words[0] = null_word(first_end - 6'd16);
        end
        if (!a_flit_r.payload && x8_format) fill_end = FIRST_HALF_END;
      end
      FK_LL_ONLY: begin
        if (a_beat_r == 2'd0) beat_words = ll_words;
        if (a_beat_r == 2'd1) beat_words[0] = null_word(first_end - 6'd16);
        if (x8_format) fill_end = FIRST_HALF_END;
      end
      FK_CONTROL: begin
        if (a_beat_r == 2'd0) begin
          beat_words[1] = kd_word_t'(ctrl_hdr);
          beat_words[2] = kd_word_t'(ctrl_word);
          beat_words[3] = null_word(first_end - 6'd3);
        end
        if (x8_format) fill_end = FIRST_HALF_END;
      end
      FK_REPLAY: begin
        fill_end = a_flit_r.rp_end;
        for (int i = 0; i < BEAT_WORDS; i++) begin
          if (flit_base + 6'(i) <= a_flit_r.rp_end) beat_words[i] = stored_words[i];
        end
        if (a_beat_r == 2'd0 && a_flit_r.rp_ll) begin
          if (a_flit_r.ll) beat_words = ll_words;
          else begin
            beat_words = '0;
            beat_words[1] = null_word(6'd14);
          end
        end
        if (a_beat_r == 2'(WIN_BEAT) && stored_split && stored_win) begin
          beat_words = '0;
          beat_words[0] = null_word(6'(WIN_WORDS));
        end
      end
      default: beat_words = '0;
    endcase

    // window in beat 2
    if (a_flit_r.win) begin
      if (a_beat_r == 2'(WIN_BEAT)) beat_words = win_words;
      if (fill_end < WIN_END) fill_end = WIN_END;
    end

    // pad from the packed or stored end to the bulk end
    if (fill_end < a_flit_r.bulk_end && (fill_end + 6'd1) >> 4 == 6'(a_beat_r)) begin
      beat_words[4'(fill_end+6'd1-flit_base)] = null_word(a_flit_r.bulk_end - fill_end - 6'd1);
    end
    if (a_beat_r == 2'd0) beat_words[0] = kd_word_t'(header);
  end

  // OUTPUT STAGE
  logic o_valid_r;
  logic o_cut_r;
  logic o_win_r;  // the beat is a window with a message
  logic o_store_r;
  kd_seq_t o_seq_r;
  kd_mode_t o_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid_r  <= 1'b0;
      o_cut_r    <= 1'b0;
      o_win_r    <= 1'b0;
      o_store_r  <= 1'b0;
      o_seq_r    <= '0;
      o_mode_r   <= '0;
      o_beat_idx <= '0;
    end else begin
      o_valid_r  <= a_valid_r;
      o_cut_r    <= a_flit_r.cut || i_abort;
      o_win_r    <= a_valid_r && a_flit_r.win && (a_beat_r == 2'(WIN_BEAT));
      o_store_r  <= a_valid_r && (a_flit_r.kind == FK_NEW) && a_flit_r.payload;
      o_seq_r    <= a_flit_r.seq;
      o_mode_r   <= a_flit_r.mode;
      o_beat_idx <= a_beat_r;
      if (i_abort) o_cut_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    o_beat <= beat_words;
  end

  assign o_beat_valid = o_valid_r && !o_cut_r;

  // Held until the window beat leaves, kept across an abort, dropped at a link-down
  logic win_out;

  assign win_out = o_beat_valid && o_win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= 1'b0;
      o_ll_drop <= 1'b0;
    end else begin
      o_ll_drop <= i_link_down && held_r;
      if (take_win) held_r <= 1'b1;
      else if (ll_take || win_out) held_r <= 1'b0;
      if (i_link_down || i_init) held_r <= 1'b0;
    end
  end
  assign o_fec = o_mode_r.fec;
  assign o_width = o_mode_r.width;

  // STORE PAYLOAD FLITS
  // A payload flit cut by an abort is still stored whole, because its bulk has left the queues.
  assign o_st_valid = o_store_r;
  assign o_st_seq = o_seq_r;
  assign o_st_idx = o_beat_idx;
  assign o_st_data = o_beat;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ll_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ll_take |-> i_ll_valid);
  c_held_taken_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ll_take && held_r);
  c_held_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_link_down && held_r && !win_out);
  // a held message is taken again only once its own window beat has gone from the pipeline
  a_held_beat_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ll_take && held_r |-> !(a_valid_r && a_flit_r.win && !a_flit_r.cut) && !win_out);
  a_replay_fits_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r && a_flit_r.kind == FK_REPLAY |-> a_flit_r.rp_end <= a_flit_r.bulk_end);
  a_pack_fits_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r |-> a_flit_r.pack_end <= a_flit_r.bulk_end);
  a_no_payload_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_valid |-> !i_hold_new);
  a_reserved_slot_not_inserted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec && reserved_r |-> dec_flit.kind != FK_LL_ONLY);
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid_r && o_mode_r.width == WIDTH_X8 |=> !o_valid_r);
  a_plan_fits_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_valid |-> plan_end <= bulk_end_word(
      mode_now.fec
  ));
  a_payload_has_bulk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r && a_flit_r.kind == FK_NEW && a_flit_r.payload && a_beat_r == (a_flit_r.ll ? 2'd1 : 2'd0)
      |-> src_kind_r[a_flit_r.ll ? 0 : 1] == WS_HDR1 && hdr1_r.kind[3]);
  a_switch_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_req |-> sw_state_r == SW_IDLE);
  // the decision sees the abort a cycle late
  a_abort_without_tx_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort || abort_r |-> !i_tx_en);
  a_take_selects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      plan_use |-> p_valid && p_flit.kind == FK_NEW && p_flit.payload && !(p_flit.ll && p_beat == 2'd0));
  // the amount formed ahead of the decision is the one of the beat it selects
  a_take_amount :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_en |-> o_take == plan_sel.take);
  // a fragment never wraps past the end of its class window, so one rotation places all of it
  a_fragment_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      plan_use |-> 6'(plan_sel.first) + 6'(plan_sel.cont_words) <= 6'(BEAT_WORDS) &&
      (!plan_sel.s1_valid || !plan_sel.s1_bulk || 6'(plan_sel.s1_base) + 6'(plan_sel.s1_words) <= 6'(BEAT_WORDS)) &&
      (!plan_sel.s2_valid || !plan_sel.s2_bulk || 6'(plan_sel.s2_base) + 6'(plan_sel.s2_words) <= 6'(BEAT_WORDS)));
  for (genvar d = 0; d < ROTATE_DIGITS; d++) begin : g_rotate_onehot
    a_rotate_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
        cont_rotate_r[d]
    ) && $onehot(
        seg1_rotate_r[d]
    ) && $onehot(
        seg2_rotate_r[d]
    ));
  end

  // amounts for the placement check
  rotate_t cont_shift_r;
  rotate_t seg1_shift_r;
  rotate_t seg2_shift_r;
  always_ff @(posedge i_clk) begin
    cont_shift_r <= cont_shift;
    seg1_shift_r <= seg1_shift;
    seg2_shift_r <= seg2_shift;
  end
  for (genvar i = 0; i < BEAT_WORDS; i++) begin : g_placed
    a_word_placed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (src_kind_r[i] != WS_CONT || bulk_words[i] == cont_src[rotate_t'(i)-cont_shift_r]) &&
        (src_kind_r[i] != WS_DATA1 || bulk_words[i] == seg1_src[rotate_t'(i)-seg1_shift_r]) &&
        (src_kind_r[i] != WS_DATA2 || bulk_words[i] == seg2_src[rotate_t'(i)-seg2_shift_r]));
  end
`endif

endmodule
