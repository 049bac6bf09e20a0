// Full-rate Reed-Solomon decoder of the receive path: two interleaved codewords per flit.
module kd_rs_dec
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_beat_valid,
    input  kd_beat_t                        i_beat,
    input  logic           [BEAT_IDX_W-1:0] i_beat_idx,
    input  kd_fec_e                         i_fec,
    input  kd_width_e                       i_width,
    input  logic           [           7:0] i_flit_num,
    input  kd_ll_meta_t                     i_ll_meta,
    output logic                            o_status_valid,
    output kd_dec_status_t                  o_status,
    output logic                            o_beat_valid,
    output kd_beat_t                        o_beat,
    output logic           [BEAT_IDX_W-1:0] o_beat_idx,
    output logic           [ RX_SLOT_W-1:0] o_beat_slot,
    output logic                            o_beat_last,
    output logic                            o_idle
);

  localparam int unsigned SLOTS = 1 << RX_SLOT_W;
  localparam int unsigned FAST_DEPTH = 3;  // kd_rs_fast stages ahead of its outputs
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam int unsigned LATE_CYCLES = 2;  // beat delay of a flit with a two-pass CRC term
  localparam int unsigned HDR_BITS = $bits(kd_hdr_t);
  localparam int unsigned SOLVE_DEPTH = 4;  // solver output to Forney result
  localparam int unsigned SLOW_DEPTH = 10;  // solver input to Forney result

  // Header bits 2 to 0
  typedef struct packed {
    logic          ll;
    kd_flit_type_e ftype;
  } hdr_kind_t;

  typedef struct packed {
    kd_fec_e     fec;
    kd_width_e   width;
    logic [7:0]  flit_num;
    kd_ll_meta_t ll;
    hdr_kind_t   kind;      // as received, before correction
  } flit_info_t;

  // FLIT CAPTURE
  logic beat_ok;
  logic beat_first;
  logic beat_last;
  logic [RX_SLOT_W-1:0] wr_slot_r;
  logic [RX_SLOT_W:0] used_r;  // slots committed and not yet read out
  kd_fec_e cur_fec_r;
  kd_width_e cur_width_r;
  logic [7:0] cur_flit_num_r;
  hdr_kind_t cur_kind_r;
  kd_fec_e flit_fec;
  // verilator lint_off UNUSEDSIGNAL
  kd_hdr_t in_hdr;  // only the flit kind is kept
  // verilator lint_on UNUSEDSIGNAL
  flit_info_t info_r[SLOTS];
  logic flit_done;

  // A last beat that arrives with the flush completes its flit, which is then kept.
  assign beat_ok = i_beat_valid && (!i_flush || (i_beat_idx == LAST_BEAT));
  assign beat_first = beat_ok && (i_beat_idx == '0);
  assign beat_last = beat_ok && (i_beat_idx == LAST_BEAT);
  assign flit_fec = beat_first ? i_fec : cur_fec_r;
  assign in_hdr = kd_hdr_t'(i_beat[HDR_BITS-1:0]);

  always_ff @(posedge i_clk) begin
    if (beat_first) begin
      cur_fec_r <= i_fec;
      cur_width_r <= i_width;
      cur_flit_num_r <= i_flit_num;
      cur_kind_r <= '{ll: in_hdr.ll, ftype: in_hdr.ftype};
    end
    if (beat_last) begin
      info_r[wr_slot_r] <= '{
          fec: cur_fec_r,
          width: cur_width_r,
          flit_num: cur_flit_num_r,
          ll: i_ll_meta,
          kind: cur_kind_r
      };
    end
  end

  logic open_r;  // a flit has started and not yet ended

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (beat_last || i_flush) begin
      open_r <= 1'b0;
    end else if (beat_first) begin
      open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
      used_r <= '0;
    end else begin
      if (beat_last) wr_slot_r <= wr_slot_r + 1'b1;
      used_r <= used_r + (RX_SLOT_W + 1)'(beat_last) - (RX_SLOT_W + 1)'(flit_done);
    end
  end

  // SYNDROMES
  logic syn_valid;
  rs_syn_t syn_a;
  rs_syn_t syn_b;
  logic [RX_SLOT_W-1:0] syn_slot_r;
  logic off_done_r;

  kd_rs_syndrome u_syndrome (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_ok && (flit_fec != FEC_OFF)),
      .i_first(beat_first),
      .i_last (beat_last),
      .i_beat (i_beat),
      .o_valid(syn_valid),
      .o_syn_a(syn_a),
      .o_syn_b(syn_b)
  );

  logic syn_t8_r;

  always_ff @(posedge i_clk) begin
    if (beat_last) begin
      syn_slot_r <= wr_slot_r;
      syn_t8_r   <= (cur_fec_r == FEC_P16);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_done_r <= 1'b0;
    end else begin
      off_done_r <= beat_last && (cur_fec_r == FEC_OFF);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  flit_info_t syn_info;  // width is not needed for a status without errors
  // verilator lint_on UNUSEDSIGNAL
  logic syn_t8;
  logic act_a;
  logic act_b;

  assign syn_info = info_r[syn_slot_r];
  assign syn_t8   = syn_t8_r;

  always_comb begin
    act_a = 1'b0;
    act_b = 1'b0;
    for (int j = 0; j < RS_NSYN; j++) begin
      if (syn_t8 || j < 8) begin
        act_a = act_a || (syn_a[j] != 8'h00);
        act_b = act_b || (syn_b[j] != 8'h00);
      end
    end
  end

  // FAST PATH
  logic [1:0] fast_valid;
  logic [1:0] fast_solved;
  rs_cw_errs_t [1:0] fast_errs;
  logic [FAST_DEPTH-1:0][RX_SLOT_W-1:0] fast_slot_r;

  for (genvar c = 0; c < RS_CW; c++) begin : g_fast
    kd_rs_fast u_fast (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (syn_valid),
        .i_syn   ((c == 0) ? syn_a : syn_b),
        .i_t8    (syn_t8),
        .o_valid (fast_valid[c]),
        .o_solved(fast_solved[c]),
        .o_errs  (fast_errs[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (syn_valid) fast_slot_r[0] <= syn_slot_r;
    for (int d = 1; d < FAST_DEPTH; d++) fast_slot_r[d] <= fast_slot_r[d-1];
  end

  logic fast_hit;
  logic [RX_SLOT_W-1:0] fast_slot;
  logic [SLOTS-1:0] fast_taken_r;  // status already sent by the fast path

  assign fast_slot = fast_slot_r[FAST_DEPTH-1];
  assign fast_hit  = fast_valid[0] && fast_solved[0] && fast_solved[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_taken_r <= '0;
    end else if (fast_valid[0]) begin
      fast_taken_r[fast_slot] <= fast_hit;
    end
  end

  // SLOW PATH
  // Codeword A enters at once and B two cycles later, so the solver sees one codeword
  // every other cycle at the flit rate of x16.
  logic bm_valid;
  rs_syn_t bm_syn;
  rs_tag_t bm_tag;
  rs_syn_t held_syn_r;
  rs_tag_t held_tag_r;
  logic [1:0] held_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_wait_r <= '0;
    end else begin
      held_wait_r <= {held_wait_r[0], syn_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (syn_valid) begin
      held_syn_r <= syn_b;
      held_tag_r <= '{slot: syn_slot_r, cw: 1'b1, t8: syn_t8, active: act_b};
    end
  end

  always_comb begin
    bm_valid = syn_valid || held_wait_r[1];
    if (syn_valid) begin
      bm_syn = syn_a;
      bm_tag = '{slot: syn_slot_r, cw: 1'b0, t8: syn_t8, active: act_a};
    end else begin
      bm_syn = held_syn_r;
      bm_tag = held_tag_r;
    end
  end

  logic bm_out_valid;
  rs_tag_t bm_out_tag;
  logic bm_out_dropped;
  rs_lam_t bm_lambda;
  rs_om_t bm_omega;
  logic bm_len_ok;
  logic [RS_CNT_W-1:0] bm_len;

  kd_rs_bm u_bm (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (bm_valid),
      .i_syn    (bm_syn),
      .i_tag    (bm_tag),
      .i_drop   (fast_taken_r),
      .o_valid  (bm_out_valid),
      .o_tag    (bm_out_tag),
      .o_dropped(bm_out_dropped),
      .o_lambda (bm_lambda),
      .o_omega  (bm_omega),
      .o_len_ok (bm_len_ok),
      .o_len    (bm_len)
  );

  logic ch_valid;
  logic ch_half;
  rs_tag_t ch_tag;
  logic [RS_T_MAX-1:0] ch_slot_valid;
  rs_pos_t [RS_T_MAX-1:0] ch_slot_pos;
  logic [RS_T_MAX-1:0][RS_OM_N-1:1][7:0] ch_slot_pow;
  logic [RS_T_MAX-1:0][7:0] ch_slot_factor;
  rs_lam_t ch_lambda;
  rs_om_t ch_omega;
  logic [RS_CNT_W:0] ch_roots;
  logic ch_len_ok;
  logic [RS_CNT_W-1:0] ch_len;

  kd_rs_chien u_chien (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (bm_out_valid),
      .i_tag        (bm_out_tag),
      .i_lambda     (bm_lambda),
      .i_omega      (bm_omega),
      .i_len_ok     (bm_len_ok),
      .i_len        (bm_len),
      .o_valid      (ch_valid),
      .o_half       (ch_half),
      .o_tag        (ch_tag),
      .o_slot_valid (ch_slot_valid),
      .o_slot_pos   (ch_slot_pos),
      .o_slot_pow   (ch_slot_pow),
      .o_slot_factor(ch_slot_factor),
      .o_lambda     (ch_lambda),
      .o_omega      (ch_omega),
      .o_roots      (ch_roots),
      .o_len_ok     (ch_len_ok),
      .o_len        (ch_len)
  );

  logic fy_valid;
  // verilator lint_off UNUSEDSIGNAL
  rs_tag_t fy_tag;  // mode and activity are settled inside the solver
  // verilator lint_on UNUSEDSIGNAL
  logic fy_uncorrectable;
  rs_cw_errs_t fy_errs;

  kd_rs_forney u_forney (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (ch_valid),
      .i_half         (ch_half),
      .i_tag          (ch_tag),
      .i_slot_valid   (ch_slot_valid),
      .i_slot_pos     (ch_slot_pos),
      .i_slot_pow     (ch_slot_pow),
      .i_slot_factor  (ch_slot_factor),
      .i_lambda       (ch_lambda),
      .i_omega        (ch_omega),
      .i_roots        (ch_roots),
      .i_len_ok       (ch_len_ok),
      .i_len          (ch_len),
      .o_valid        (fy_valid),
      .o_tag          (fy_tag),
      .o_uncorrectable(fy_uncorrectable),
      .o_errs         (fy_errs)
  );

  // Drop mark of each codeword, in step with it from the solver output to the Forney result
  logic [SOLVE_DEPTH-1:0] dropped_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_line_r <= '0;
    end else begin
      dropped_line_r <= {dropped_line_r[SOLVE_DEPTH-2:0], bm_out_valid && bm_out_dropped};
    end
  end

  // Codeword A waits for B of the same flit
  rs_cw_errs_t slow_a_errs_r;
  logic slow_a_unc_r;

  always_ff @(posedge i_clk) begin
    if (fy_valid && !fy_tag.cw) begin
      slow_a_errs_r <= fy_errs;
      slow_a_unc_r  <= fy_uncorrectable;
    end
  end

  // STATUS CANDIDATES
  function automatic kd_dec_status_t base_status(logic [RX_SLOT_W-1:0] slot, kd_fec_e fec,
                                                 kd_ll_meta_t ll, logic [7:0] flit_num);
    kd_dec_status_t st;
    st = '0;
    st.slot = slot;
    st.fec = fec;
    st.ll = ll;
    st.flit_num = flit_num;
    return st;
  endfunction

  flit_info_t fast_info;
  flit_info_t slow_info;
  kd_dec_status_t fast_status;
  kd_dec_status_t off_status;
  kd_dec_status_t slow_status;
  logic slow_fresh;

  assign fast_info  = info_r[fast_slot];
  assign slow_info  = info_r[fy_tag.slot];
  assign slow_fresh = fy_valid && fy_tag.cw && !dropped_line_r[SOLVE_DEPTH-1];

  always_comb begin
    fast_status = status_errs(
      base_status(
        fast_slot, fast_info.fec, fast_info.ll, fast_info.flit_num
      ),
      fast_errs[0],
      fast_errs[1],
      1'b0,
      fast_info.width
    );
    off_status = base_status(syn_slot_r, syn_info.fec, syn_info.ll, syn_info.flit_num);
    slow_status = status_errs(
      base_status(
        fy_tag.slot, slow_info.fec, slow_info.ll, slow_info.flit_num
      ),
      slow_a_errs_r,
      fy_errs,
      slow_a_unc_r || fy_uncorrectable,
      slow_info.width
    );
  end

  // STATUS ARBITER
  // The fast path always wins so that it keeps its latency. A flit without FEC or a slow
  // flit that loses waits one or two cycles in its own holding register.
  // kd_crc_fix serves single-pass statuses ahead of the second pass of a two-pass status, so
  // one of the two cycles after a two-pass status must stay free to keep its CRC term within 4
  // cycles. The other statuses wait in the first cycle when a fast verdict is due in the second,
  // and in the second when the first carried a status.
  logic [LATE_CYCLES-1:0] late_valid_r;
  logic hold_after_late;
  logic off_pend_r;
  logic slow_pend_r;
  kd_dec_status_t off_pend_status_r;
  kd_dec_status_t slow_pend_status_r;
  hdr_kind_t off_pend_kind_r;
  hdr_kind_t slow_pend_kind_r;
  logic off_any;
  logic slow_any;
  kd_dec_status_t off_pick;
  kd_dec_status_t slow_pick;
  hdr_kind_t off_pick_kind;
  hdr_kind_t slow_pick_kind;
  logic grant_off;
  logic grant_slow;
  logic status_valid_nxt;
  kd_dec_status_t status_nxt;
  hdr_kind_t status_kind_nxt;  // raw header kind of the chosen flit

  assign off_any = off_done_r || off_pend_r;
  assign slow_any = slow_fresh || slow_pend_r;
  assign off_pick = off_pend_r ? off_pend_status_r : off_status;
  assign slow_pick = slow_pend_r ? slow_pend_status_r : slow_status;
  assign off_pick_kind = off_pend_r ? off_pend_kind_r : syn_info.kind;
  assign slow_pick_kind = slow_pend_r ? slow_pend_kind_r : slow_info.kind;
  // A syndrome two cycles ago can give a fast verdict in the next cycle
  assign hold_after_late = (late_valid_r[0] && held_wait_r[1]) || (late_valid_r[1] && o_status_valid);
  assign grant_off = off_any && !fast_hit && !hold_after_late;
  assign grant_slow = slow_any && !fast_hit && !off_any && !hold_after_late;
  assign status_valid_nxt = fast_hit || ((off_any || slow_any) && !hold_after_late);

  always_comb begin
    if (fast_hit) begin
      status_nxt = fast_status;
      status_kind_nxt = fast_info.kind;
    end else if (off_any) begin
      status_nxt = off_pick;
      status_kind_nxt = off_pick_kind;
    end else begin
      status_nxt = slow_pick;
      status_kind_nxt = slow_pick_kind;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_pend_r <= 1'b0;
      slow_pend_r <= 1'b0;
      o_status_valid <= 1'b0;
    end else begin
      off_pend_r <= off_any && !grant_off;
      slow_pend_r <= slow_any && !grant_slow;
      o_status_valid <= status_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (off_any && !grant_off) begin
      off_pend_status_r <= off_pick;
      off_pend_kind_r   <= off_pick_kind;
    end
    if (slow_any && !grant_slow) begin
      slow_pend_status_r <= slow_pick;
      slow_pend_kind_r   <= slow_pick_kind;
    end
    if (status_valid_nxt) o_status <= status_nxt;
  end

  // IDLE FLITS
  // The receive unit takes nothing from beats 1 to 3 of an idle flit at x16, so such a flit leaves as
  // its beat 0 alone and the output gains three cycles on the input. The kind is read from the header
  // corrected with the status error list, exactly as the receive unit reads it. An idle flit with an
  // LL message keeps its four beats, because the final copies of such flits back to back would overrun
  // the copy queue of the joiner. Every flit read at x8 keeps its four beats, because beat 2 may hold
  // the LL window, and an x8 flit gives the output four cycles anyway.
  hdr_kind_t kind_flip;
  hdr_kind_t status_kind;
  logic status_short;

  always_comb begin
    kind_flip = '0;
    for (int e = 0; e < MAX_ERRS; e++) begin
      if (status_nxt.errs[e].valid && (status_nxt.errs[e].pos == '0))
        kind_flip = kind_flip ^ hdr_kind_t'(status_nxt.errs[e].value[$bits(hdr_kind_t)-1:0]);
    end
    status_kind = status_kind_nxt ^ kind_flip;
    status_short = (status_kind.ftype == FT_IDLE) && !status_kind.ll &&
        (info_r[status_nxt.slot].width == WIDTH_X16);
  end

  // FLIT BUFFER
  // A flit with more than four errors in a codeword needs two passes of the CRC
  // term, so its beats wait two more cycles and reach the unpacker after the term.
  logic [RX_SLOT_W-1:0] head_slot;
  logic buffer_reading;
  logic status_late;
  logic [LATE_CYCLES-1:0][RX_SLOT_W-1:0] late_slot_r;
  logic [SLOTS-1:0] release_mask;

  always_comb begin
    status_late = 1'b0;
    for (int e = 0; e < MAX_ERRS; e++) begin
      if ((e % RS_T_MAX) >= RS_T_MAX / 2 && status_nxt.errs[e].valid) status_late = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= '0;
    end else begin
      late_valid_r <= {late_valid_r[LATE_CYCLES-2:0], status_valid_nxt && status_late};
    end
  end

  always_ff @(posedge i_clk) begin
    late_slot_r <= {late_slot_r[LATE_CYCLES-2:0], status_nxt.slot};
  end

  always_comb begin
    release_mask = '0;
    if (status_valid_nxt && !status_late) release_mask[status_nxt.slot] = 1'b1;
    if (late_valid_r[LATE_CYCLES-1]) release_mask[late_slot_r[LATE_CYCLES-1]] = 1'b1;
  end

  kd_rs_flitbuf u_flitbuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (beat_ok),
      .i_wr_slot     (wr_slot_r),
      .i_wr_idx      (i_beat_idx),
      .i_wr_beat     (i_beat),
      .i_solved_valid(status_valid_nxt),
      .i_solved_slot (status_nxt.slot),
      .i_solved_errs (status_nxt.errs),
      .i_solved_short(status_short),
      .i_release     (release_mask),
      .o_beat_valid  (o_beat_valid),
      .o_beat        (o_beat),
      .o_beat_idx    (o_beat_idx),
      .o_beat_slot   (o_beat_slot),
      .o_beat_last   (o_beat_last),
      .o_flit_done   (flit_done),
      .o_head_slot   (head_slot),
      .o_reading     (buffer_reading)
  );

  // IDLE
  // Every status leaves before its flit is read out, so an empty buffer owes nothing.
  assign o_idle = !open_r && (used_r == '0) && !buffer_reading && !o_status_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BEAT_IDX_W-1:0] next_idx_r;

  always_ff @(posedge i_clk) begin
    if (beat_ok) next_idx_r <= i_beat_idx + 1'b1;
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_ok && open_r |-> i_beat_idx == next_idx_r);
  a_flit_starts_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_ok && !open_r |-> i_beat_idx == '0);
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_first |-> used_r < (RX_SLOT_W + 1)'(SLOTS));
  a_head_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_slot_r == head_slot + RX_SLOT_W'(used_r));
  // The solver's stage 2 reads the fast verdict four cycles after the syndromes
  a_fast_verdict_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syn_valid |-> ##3 fast_valid[0]);
  a_fast_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fast_valid[0] == fast_valid[1]);
  a_off_pend_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_pend_r |-> !off_done_r);
  a_slow_pend_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slow_pend_r |-> !slow_fresh);
  // A fast verdict is never due without the warning that holds the other statuses
  a_fast_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_wait_r[1] |=> !fast_valid[0]);
  // A two-pass CRC term comes 3 cycles after its status and one later for each status in the
  // next two cycles, so these two keep every term within 4 cycles
  a_crc_term_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_valid_r[0] ##1 o_status_valid |=> !o_status_valid);
  a_two_pass_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_valid_r[0] |=> !late_valid_r[0]);
  a_slow_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fy_valid && !fy_tag.cw |-> ##2 fy_valid && fy_tag.cw);
  // Dropped codewords keep their valid, so both latencies hold for every codeword
  a_slow_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bm_valid && !bm_tag.cw |-> ##SLOW_DEPTH fy_valid && !fy_tag.cw);
  a_solve_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bm_out_valid |-> ##SOLVE_DEPTH fy_valid);
  a_dropped_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bm_out_valid && bm_out_dropped |-> !bm_out_tag.active);

  // One status per flit
  // A completed flit owes a status until it gets one. Its slot comes round again only after its
  // beats have left, which needs the status, so a missing status shows at the reuse of the slot.
  logic [SLOTS-1:0] status_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_owed_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (beat_last && (wr_slot_r == RX_SLOT_W'(s))) status_owed_r[s] <= 1'b1;
        else if (o_status_valid && (o_status.slot == RX_SLOT_W'(s))) status_owed_r[s] <= 1'b0;
      end
    end
  end

  a_status_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_status_valid |-> status_owed_r[o_status.slot]);
  a_status_before_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_last |-> !status_owed_r[wr_slot_r]);
  a_status_before_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && (o_beat_idx == '0) |-> !status_owed_r[o_beat_slot]);
  // verilator lint_off UNUSEDSIGNAL
  kd_hdr_t out_hdr;  // only the flit kind is checked
  // verilator lint_on UNUSEDSIGNAL

  assign out_hdr = kd_hdr_t'(o_beat[HDR_BITS-1:0]);

  a_short_flit_is_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && o_beat_last && (o_beat_idx == '0) |-> out_hdr.ftype == FT_IDLE && !out_hdr.ll);
  a_idle_owes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_beat_valid);
  a_status_clean_without_fec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_status_valid && o_status.fec == FEC_OFF |-> !o_status.corrected && !o_status.uncorrectable);
`endif

endmodule
