// Flit slot engine: decides each slot's flit, runs the mode switch and steps the beats of the slot.
module kd_pack_slot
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

    // LL input
    input  logic i_ll_valid,
    input  logic i_held,      // a window message waits in the capture registers
    output logic o_ll_take,
    output logic o_ll_block,
    output logic o_ll_place,  // a message, held or new, is placed in this slot
    output logic o_win_take,  // a message is placed in the window of beat 2

    // replay buffer and sequence
    input  kd_seq_t                  i_next_seq,
    input  kd_seq_t                  i_last_acked,
    input  logic                     i_hold_new,
    input  logic                     i_rp_valid,
    input  kd_seq_t                  i_rp_seq,
    input  logic                     i_rp_ll,
    input  logic    [WORD_IDX_W-1:0] i_rp_end,
    output logic                     o_rp_take,
    output logic                     o_rp_rd_en,
    output kd_seq_t                  o_rp_rd_seq,
    output logic    [BEAT_IDX_W-1:0] o_rp_rd_beat,
    output logic                     o_new_valid,
    output logic    [WORD_IDX_W-1:0] o_new_end,
    output logic                     o_new_ll,

    // planner
    output logic          [WORD_IDX_W-1:0] o_pack_end,
    output logic                           o_pack_x8,
    output logic                           o_consume2,
    input  logic                           i_plan_ready,
    input  logic                           i_plan_ready_ll,
    input  logic                           i_plan_ready2,
    input  logic                           i_plan_x8,
    input  logic                           i_plan_open,
    input  logic          [WORD_IDX_W-1:0] i_plan_end,
    input  kd_plan_beat_t [FLIT_BEATS-1:0] i_plan,
    input  kd_plan_beat_t [FLIT_BEATS-1:0] i_plan_ll,

    // class queues
    output logic [NUM_CLASSES-1:0][4:0] o_take,    // words, ahead of o_take_en
    output logic                        o_take_en,

    // beat to the assembly stage
    output logic                           o_valid,
    output logic          [BEAT_IDX_W-1:0] o_beat,
    output kd_slot_flit_t                  o_flit,
    output kd_plan_beat_t                  o_plan
);

  localparam int unsigned SEQ_WINDOW = REPLAY_FLITS;
  localparam logic [WORD_IDX_W-1:0] FIRST_HALF_END = WORD_IDX_W'(SPLIT_WORD - 1);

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
  kd_slot_flit_t cur_flit_r;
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
  assign mode_now   = !up_r ? i_mode : (switch_now ? sw_target_r : tx_mode_r);
  logic big_plan;

  assign big_distance = sw_seq_r - i_last_acked;
  assign big_acked = (big_distance == '0) || (big_distance > kd_seq_t'(SEQ_WINDOW));
  assign big_plan = i_plan_open && (i_plan_end > min_end(tx_mode_r.fec, sw_target_r.fec));

  // LL INPUT
  // A held window message is offered again ahead of the holding register
  logic ll_valid;

  assign ll_valid = i_held || i_ll_valid;

  // SLOT DECISION
  kd_slot_flit_t dec_flit;
  logic take_ll;
  logic reserve_nxt;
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
    dec_flit.payload = (dec_flit.kind == FK_NEW) && !i_hold_new &&
        (take_ll ? i_plan_ready_ll : i_plan_ready);
    if (dec_flit.payload) begin
      dec_flit.seq = i_next_seq;
      dec_flit.pack_end = i_plan_end;
      dec_flit.split = i_plan_x8 && (mode_now.width == WIDTH_X8);
      // the first half of an x8 plan sent at x16 ends at word 31, and the rest is padded
      if (i_plan_x8 && (mode_now.width == WIDTH_X16)) dec_flit.pack_end = FIRST_HALF_END;
    end
  end

  // SECOND HALF DECISION
  // At x8 the window in beat 2 is decided at phase 4, from the holding register at that cycle.
  // Flits of the x8 format (split payload, idle, inserted and control flits) have one. A cut flit
  // takes no message.
  logic dec2;
  logic win_ok;
  logic take_win;

  assign dec2 = slot_on_r && (cur_flit_r.mode.width == WIDTH_X8) && (phase_r == 3'(2 * WIN_BEAT));

  function automatic logic has_window(input kd_flit_kind_e kind, input logic payload,
                                      input logic split);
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

  assign no_win_dec = (mode_now.width == WIDTH_X8) && !has_window(
      dec_flit.kind, dec_flit.payload, dec_flit.split
  );
  assign no_win_hold = slot_on_r && (cur_flit_r.mode.width == WIDTH_X8) && !win_ok &&
      (phase_r < 3'(2 * WIN_BEAT));

  // With tx_en low (link down, training, retrain, and the rest of a cut slot) no slot can be decided,
  // so LL input is held off. A message taken in a retrain would otherwise wait for the whole retrain.
  assign o_ll_block = !i_tx_en || (dec ? (reserve_nxt || no_win_dec) :
      ((up_r && reserved_r) || no_win_hold));
  assign take_win = dec2 && win_ok && ll_valid && !cur_flit_r.cut && !i_abort;

  logic ll_take;

  assign ll_take = (dec && take_ll) || take_win;
  assign o_ll_take = ll_take && !i_held;
  assign o_ll_place = ll_take;
  assign o_win_take = take_win;
  assign o_rp_take = dec && (dec_flit.kind == FK_REPLAY);
  assign o_new_valid = dec && dec_flit.payload;
  assign o_new_end = i_plan_end;
  assign o_new_ll = take_ll;

  // PLANNER CONTROL
  assign o_pack_end = pack_end_now;
  assign o_pack_x8 = (mode_now.width == WIDTH_X8);
  assign o_consume2 = dec2 && cur_flit_r.split;

  // PLAN STAGE
  logic p_valid;
  logic [BEAT_IDX_W-1:0] p_beat;
  kd_slot_flit_t p_flit;
  logic step2;

  assign step2 = (cur_flit_r.mode.width == WIDTH_X8);
  always_comb begin
    p_flit = dec ? dec_flit : cur_flit_r;
    if (dec2) begin
      p_flit.win   = take_win;
      p_flit.half2 = cur_flit_r.split && i_plan_ready2;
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
  assign plan_sel = slot_on_r ? (plan_ll_half ? i_plan_ll[plan_idx] : i_plan[plan_idx]) : i_plan[0];
  assign use_cur = slot_on_r && p_valid && (cur_flit_r.kind == FK_NEW) && cur_flit_r.payload &&
      plan_sel.valid && !(plan_ll_half && plan_idx == 2'd0) && (!second_half || p_flit.half2) &&
      !(!p_flit.split && p_flit.pack_end < 6'(SPLIT_WORD) && p_beat[1]);
  assign use_dec = (dec_flit.kind == FK_NEW) && dec_flit.payload && i_plan[0].valid && !dec_flit.ll;
  assign plan_use = use_cur || (dec && use_dec);

  assign o_valid = p_valid;
  assign o_beat = p_beat;
  assign o_flit = p_flit;
  assign o_plan = plan_sel;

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
      if (slot_on_r)
        o_take[c] = take_ll_half ? i_plan_ll[take_idx].take[c] : i_plan[take_idx].take[c];
      else o_take[c] = i_plan[0].take[c];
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
          cur_flit_r.half2 <= cur_flit_r.split && i_plan_ready2;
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
          if (o_new_valid && i_plan_end > pack_end_now) sw_seq_r <= i_next_seq;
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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ll_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ll_take |-> i_ll_valid);
  a_no_payload_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_valid |-> !i_hold_new);
  a_reserved_slot_not_inserted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec && reserved_r |-> dec_flit.kind != FK_LL_ONLY);
  a_plan_fits_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_valid |-> i_plan_end <= bulk_end_word(
      mode_now.fec
  ));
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
`endif

endmodule
