// Bulk planner: plans the next payload flit a slot ahead, with and without an LL message in beat 0.
// At x8 it plans each flit as two halves of two beats, the second with and without the LL window.
module kd_pack_plan
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // class queue descriptors
    output logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] o_plan_msg,
    output logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] o_sent_msg,  // messages of the plan being sent
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc0,
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc1,

    // peer credit
    input logic                i_peer_credit_valid,
    input logic [         2:0] i_peer_credit_class,
    input logic [CREDIT_W-1:0] i_peer_credit_count,

    input logic [          31:0] i_wrr_weights,
    input logic                  i_plan_en,   // the link is up: passes may start
    input logic [WORD_IDX_W-1:0] i_pack_end,  // packed end for a pass that starts now
    input logic                  i_pack_x8,   // a pass that starts now plans in halves

    // slot decision
    input  logic                  i_consume,     // a payload flit takes the plan
    input  logic                  i_consume_ll,  // it carries an LL message
    input  logic                  i_consume_x8,  // its slot lasts eight cycles
    input  logic                  i_consume2,    // the second half of an x8 flit is decided
    input  logic                  i_consume2_ll, // it carries the LL window
    output logic                  o_ready,       // the plan without LL has bulk and may be taken
    output logic                  o_ready_ll,    // the same with LL in beat 0
    output logic                  o_ready2,      // the second half is planned
    output logic                  o_plan_x8,     // the open plan is the first half of an x8 flit
    output logic                  o_plan_open,   // the current plan has not been taken
    output logic [WORD_IDX_W-1:0] o_plan_end,

    output kd_plan_beat_t [FLIT_BEATS-1:0] o_plan,
    output kd_plan_beat_t [FLIT_BEATS-1:0] o_plan_ll
);

  localparam int unsigned NC = NUM_CLASSES;

  // PASS CONTROL
  // A pass plans one beat per cycle. After a plan is taken the next pass starts so that its
  // third beat falls on the next slot decision. A pass starts only while the link is up, so that
  // its packed end is that of the mode in force. At x8 a pass plans one half of a flit, and the
  // second half is planned after the first is taken, in time for its decision four cycles later.
  localparam int unsigned COPIES = 32;
  localparam logic [WORD_IDX_W-1:0] FIRST_HALF_END = WORD_IDX_W'(SPLIT_WORD - 1);

  logic pass_run_r;
  logic [BEAT_IDX_W-1:0] pass_beat_r;
  logic [WORD_IDX_W-1:0] pass_end_r;
  logic pass_x8_r;  // the pass plans half a flit
  logic pass_half_r;  // it is the second half
  logic half2_r;  // the next pass plans the second half
  logic consumed_r;
  logic take_ll_r;
  logic [2:0] restart_cnt_r;
  logic init_r;
  logic restart;
  logic [BEAT_IDX_W-1:0] pass_last;
  logic cancel2;
  logic half2_nxt;

  assign pass_last = pass_x8_r ? 2'd1 : 2'd3;
  // A second half whose pass never started (the link stopped) is dropped, and its flit pads
  assign cancel2 = i_consume2 && half2_r;

  kd_var_t var_r;
  kd_var_t var_ll_r;

  // Whether a pass starts at the end of the next cycle, known a cycle ahead so that the state
  // selects can come from registers. The link-up condition is applied when it is used.
  logic consumed_nxt;
  logic [2:0] restart_cnt_nxt;
  logic run_nxt;
  logic restart_pre;
  logic restart_ll_pre;
  logic restart_pre_r;
  logic empty_pass;

  assign empty_pass = pass_run_r && !restart && (pass_beat_r == 2'd1) && !pass_half_r;

  assign restart = restart_pre_r && i_plan_en && !init_r;

  always_comb begin
    half2_nxt = half2_r;
    if (i_consume) half2_nxt = i_consume_x8 && pass_x8_r;
    if (restart || cancel2) half2_nxt = 1'b0;
    // an x16 plan taken at x8 leaves the planner idle for the rest of the slot
    consumed_nxt = (consumed_r && !restart) || i_consume || (i_consume2 && !cancel2);
    restart_cnt_nxt = i_consume ? ((i_consume_x8 && !pass_x8_r) ? 3'd4 : 3'd0) :
        ((restart_cnt_r != 3'd0) ? restart_cnt_r - 3'd1 : 3'd0);
    run_nxt = !init_r && (restart || (pass_run_r && pass_beat_r != pass_last));
    // A pass whose first bulk beat placed nothing starts again at once rather than after its
    // last beat, so that it costs at most one idle flit.
    restart_pre = i_init ? 1'b0 :
        (consumed_nxt ? (restart_cnt_nxt == 3'd0) :
         ((!run_nxt || empty_pass) && !(var_r.has_bulk && !restart)));
    restart_ll_pre = consumed_nxt && (i_consume ? i_consume_ll :
                                      ((i_consume2 && !cancel2) ? i_consume2_ll : take_ll_r));
    if (init_r) begin
      restart_pre = 1'b0;
      restart_ll_pre = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_run_r <= 1'b0;
      pass_beat_r <= '0;
      pass_end_r <= '0;
      pass_x8_r <= 1'b0;
      pass_half_r <= 1'b0;
      half2_r <= 1'b0;
      consumed_r <= 1'b0;
      take_ll_r <= 1'b0;
      restart_cnt_r <= '0;
      init_r <= 1'b0;
      restart_pre_r <= 1'b0;
    end else begin
      init_r <= i_init;
      restart_pre_r <= restart_pre;
      consumed_r <= consumed_nxt;
      restart_cnt_r <= restart_cnt_nxt;
      half2_r <= half2_nxt;
      if (i_consume) take_ll_r <= i_consume_ll;
      else if (i_consume2 && !cancel2) take_ll_r <= i_consume2_ll;
      if (restart) begin
        pass_run_r  <= 1'b1;
        pass_beat_r <= '0;
        pass_half_r <= half2_r;
        if (!half2_r) begin
          pass_end_r <= i_pack_end;
          pass_x8_r  <= i_pack_x8;
        end
      end else if (pass_run_r) begin
        if (pass_beat_r == pass_last) pass_run_r <= 1'b0;
        else pass_beat_r <= pass_beat_r + 2'd1;
      end
      if (init_r) begin
        pass_run_r <= 1'b0;
        consumed_r <= 1'b0;
        half2_r <= 1'b0;
      end
    end
  end

  logic avail;
  assign avail = (!pass_run_r || (!pass_x8_r && pass_beat_r[1])) && !consumed_r && !pass_half_r;
  assign o_ready = avail && var_r.has_bulk;
  // a pass whose variant without LL is empty starts again at once, so its other variant is not offered
  assign o_ready_ll = avail && var_ll_r.has_bulk && var_r.has_bulk;
  // Both variants of a second half tile it, with null segments where nothing was placed
  assign o_ready2 = pass_half_r && !pass_run_r && !consumed_r;
  assign o_plan_x8 = pass_x8_r;
  assign o_plan_open = !consumed_r && !pass_half_r;
  assign o_plan_end = pass_end_r;

  // BEAT GEOMETRY
  // Beats are numbered in the flit. A first half ends at word 31, and the second starts with a
  // header at word 32.
  function automatic logic [4:0] beat_words(input logic [1:0] beat, input logic [WORD_IDX_W-1:0] pack_end);
    case (beat)
      2'd0: return 5'd15;
      2'd3: return 5'(pack_end - 6'd47);
      default: return 5'd16;
    endcase
  endfunction

  function automatic logic [1:0] flit_beat(input logic [1:0] beat, input logic x8, input logic half);
    return x8 ? {half, beat[0]} : beat;
  endfunction

  function automatic logic [3:0] beat_first(input logic [1:0] beat);
    return (beat == 2'd0) ? 4'd1 : 4'd0;
  endfunction

  typedef struct packed {
    logic [4:0]      words;
    logic [2:0][5:0] later;
    logic [1:0]      left;
    logic [3:0]      next_first;
    logic [4:0]      next_words;
    logic [5:0]      next_reach;
  } geo_t;

  // Geometry of the beat planned in the next cycle, registered once per variant
  logic [BEAT_IDX_W-1:0] beat_nxt;
  logic [WORD_IDX_W-1:0] end_nxt;
  logic x8_nxt;
  logic half_nxt;
  logic [BEAT_IDX_W-1:0] last_nxt;
  geo_t geo_nxt;
  geo_t geo_r;
  geo_t geo_ll_r;

  always_comb begin
    logic [1:0] following;
    logic [1:0] flit_nxt;
    logic [WORD_IDX_W-1:0] pass_end;
    beat_nxt = restart ? 2'd0 : ((pass_run_r && pass_beat_r != pass_last) ? pass_beat_r + 2'd1 : pass_beat_r);
    x8_nxt = (restart && !half2_r) ? i_pack_x8 : pass_x8_r;
    half_nxt = restart ? half2_r : pass_half_r;
    pass_end = (restart && !half2_r) ? i_pack_end : pass_end_r;
    end_nxt = (x8_nxt && !half_nxt) ? FIRST_HALF_END : pass_end;
    last_nxt = x8_nxt ? 2'd1 : 2'd3;
    following = beat_nxt + 2'd1;
    flit_nxt = flit_beat(beat_nxt, x8_nxt, half_nxt);
    geo_nxt.words = beat_words(flit_nxt, end_nxt);
    geo_nxt.left = last_nxt - beat_nxt;
    geo_nxt.next_first = beat_first(flit_beat(following, x8_nxt, half_nxt));
    geo_nxt.next_words = beat_words(flit_beat(following, x8_nxt, half_nxt), end_nxt);
    geo_nxt.next_reach = end_nxt - {flit_beat(following, x8_nxt, half_nxt), 4'd0} -
        6'(beat_first(flit_beat(following, x8_nxt, half_nxt)));
    for (int j = 1; j <= 3; j++) begin
      logic [5:0] sum;
      sum = '0;
      for (int b = 1; b <= 3; b++) begin
        if (b <= j && 32'(beat_nxt) + b <= 32'(last_nxt)) begin
          sum = sum + 6'(beat_words(flit_beat(beat_nxt + 2'(b), x8_nxt, half_nxt), end_nxt));
        end
      end
      geo_nxt.later[j-1] = sum;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) geo_r <= '0;
    else geo_r <= geo_nxt;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) geo_ll_r <= '0;
    else geo_ll_r <= geo_nxt;
  end

  // OFFER REFRESH
  // Computed from the bookkeeping of the variant without LL.
  logic [NC-1:0][CREDIT_W-1:0] freed_r;
  kd_class_offer_t [NC-1:0] ref_offer;

  // Offers computed from the second beat of a pass on are used in the next flit and take its whole
  // line budget. Known a cycle ahead, one copy per class.
  logic [NC-1:0] fresh_copy_r;

  for (genvar c = 0; c < NC; c++) begin : g_fresh
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) fresh_copy_r[c] <= 1'b1;
      else fresh_copy_r[c] <= !half2_nxt && (!run_nxt || (beat_nxt != 2'd0));
    end
  end
  assign o_plan_msg = var_r.msg;

  kd_pack_offer u_offer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_desc0(i_desc0),
      .i_desc1(i_desc1),
      .i_pos  (var_r.pos),
      .i_mid  (var_r.mid),
      .i_lines(var_r.lines),
      .i_credit(var_r.credit),
      .i_freed(freed_r),
      .i_fresh(fresh_copy_r),
      .o_offer(ref_offer)
  );

  // The bookkeeping takes a peer count in the cycle it arrives, so that the credit reaches the
  // offers a cycle sooner.
  logic [NC-1:0][CREDIT_W-1:0] freed_nxt;

  always_comb begin
    freed_nxt = freed_r;
    if (i_peer_credit_valid) freed_nxt[i_peer_credit_class] = i_peer_credit_count;
    if (init_r) freed_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freed_r <= '0;
    else freed_r <= freed_nxt;
  end

  // VARIANTS
  // The variant with LL plans from the second beat on. It takes a refresh only for classes that
  // neither variant has placed in this pass, because the refresh follows the other's bookkeeping.
  kd_var_t next;
  kd_var_t next_ll;
  logic step;
  logic step_ll;

  // beat flags of the next cycle, registered once per variant
  logic first_bulk_r;
  logic first_bulk_ll_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step <= 1'b0;
      first_bulk_r <= 1'b0;
    end else begin
      step <= run_nxt;
      first_bulk_r <= run_nxt && (beat_nxt == 2'd0) && !half_nxt;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_ll <= 1'b0;
      first_bulk_ll_r <= 1'b0;
    end else begin
      step_ll <= run_nxt && (beat_nxt != 2'd0);
      first_bulk_ll_r <= run_nxt && (beat_nxt == 2'd1) && !half_nxt;
    end
  end

  kd_pack_beat u_beat (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_state     (var_r),
      .i_step      (step),
      .i_first_bulk(first_bulk_r),
      .i_beat      (pass_beat_r),
      .i_words     (geo_r.words),
      .i_later     (geo_r.later),
      .i_beats_left(geo_r.left),
      .i_next_first(geo_r.next_first),
      .i_next_words(geo_r.next_words),
      .i_next_reach(geo_r.next_reach),
      .i_ref       (ref_offer),
      .i_ref_ok    ('1),
      .i_weights   (i_wrr_weights),
      .i_freed     (freed_nxt),
      .o_next      (next)
  );

  kd_pack_beat u_beat_ll (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_state     (var_ll_r),
      .i_step      (step_ll),
      .i_first_bulk(first_bulk_ll_r),
      .i_beat      (pass_beat_r),
      .i_words     (geo_ll_r.words),
      .i_later     (geo_ll_r.later),
      .i_beats_left(geo_ll_r.left),
      .i_next_first(geo_ll_r.next_first),
      .i_next_words(geo_ll_r.next_words),
      .i_next_reach(geo_ll_r.next_reach),
      .i_ref       (ref_offer),
      .i_ref_ok    (~(var_r.touched | var_ll_r.touched)),
      .i_weights   (i_wrr_weights),
      .i_freed     (freed_nxt),
      .o_next      (next_ll)
  );

  // Start state of a new flit from the end state of the one taken
  function automatic kd_var_t new_pass(input kd_var_t s, input logic [WORD_IDX_W-1:0] pack_end,
                                       input logic stale, input logic fresh_credit);
    kd_var_t r;
    r = s;
    r.cont_valid = 1'b0;
    r.cont_used = '0;
    r.head = 4'd1;
    r.first_open = 1'b1;
    r.has_bulk = 1'b0;
    r.touched = '0;
    r.pend.old = 1'b1;
    if (r.lazy.valid) r.lazy.crossed = 1'b1;
    for (int c = 0; c < NC; c++) begin
      r.room[c] = 5'd15;
      r.reach[c] = pack_end - 6'd1;
      r.offer[c].cur = s.offer[c].fresh;
      r.offer[c].next_cur = s.offer[c].next_fresh;
      r.lines[c] = '0;
      if (stale) r.hold[c] = HOLD_W'(REFRESH_CYCLES);
      if (fresh_credit) begin
        r.sent[c] = '0;
        r.credit[c] = class_buf_lines(kd_class_e'(c));
        r.offer[c] = '0;
        r.hold[c] = HOLD_W'(REFRESH_CYCLES);
      end
    end
    return r;
  endfunction

  // A class placed late in a pass keeps its own offer into the next one until a refresh includes
  // the placement. Its bound then takes the credit that has arrived since the bound was counted, so
  // that the first beat of the pass does not miss it. Picks, lazy updates and refreshes of this cycle
  // take precedence, and the boost is formed from the registered state alone.
  // verilator lint_off UNUSEDSIGNAL
  // Only the offers, the hold counts and the lazy segment of the registered state are needed.
  function automatic kd_var_t credit_held(input kd_var_t s, input kd_var_t v, input logic [NC-1:0] ref_ok,
                                          input logic [NC-1:0][CREDIT_W-1:0] freed);
    kd_var_t r;
    r = s;
    for (int c = 0; c < NC; c++) begin
      logic kept;
      kd_bound_t bound;
      kept = !s.pend.one1[c] && !s.pend.one2_other[c] && !s.pend.one2_same[c] &&
          !(v.lazy.valid && v.lazy.cls == 3'(c)) && !(ref_ok[c] && v.hold[c] == '0);
      bound = credit_bound(v.offer[c].bound, freed[c] - v.offer[c].mark);
      if (kept) begin
        r.offer[c].bound = bound;
        r.offer[c].fresh = fresh_offer(bound);
        r.offer[c].mark  = freed[c];
      end
    end
    return r;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Start state of the second half of an x8 flit. Only the beat geometry starts again. The offers
  // are cut again to the lines left in the flit, from registers, because a class whose segment
  // ended at word 31 would otherwise wait for a refresh that comes a cycle after beat 2.
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound, the line position and the lines of the registered state are needed.
  function automatic kd_var_t new_half(input kd_var_t s, input kd_var_t v,
                                       input logic [WORD_IDX_W-1:0] pack_end, input logic stale);
    kd_var_t r;
    r = s;
    r.cont_valid = 1'b0;
    r.cont_used = '0;
    r.head = 4'd0;
    r.has_bulk = 1'b1;
    r.touched = '0;
    for (int c = 0; c < NC; c++) begin
      r.room[c] = 5'd16;
      r.reach[c] = pack_end - 6'(SPLIT_WORD);
      r.offer[c].cur = line_offer(v.offer[c].bound, v.pos[c][3:0], 3'd4 - v.lines[c]);
      r.offer[c].bound = v.offer[c].bound;
      r.offer[c].next_cur = '0;
      r.offer[c].next_fresh = '0;
      r.offer[c].next_bound = '0;
      if (stale) r.hold[c] = HOLD_W'(REFRESH_CYCLES);
    end
    return r;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Init starts from the reset state, because the queues have dropped every message, partly sent
  // ones too, and credit starts full. The state selects reach about 2,400 bits, so each slice of
  // each variant has its own copy of them.
  localparam int unsigned VAR_W = $bits(kd_var_t);
  localparam int unsigned SLICE_W = (VAR_W + COPIES - 1) / COPIES;

  typedef logic [VAR_W-1:0] var_bits_t;

  var_bits_t next_bits;
  var_bits_t next_ll_bits;
  var_bits_t start_bits;
  var_bits_t start_ll_bits;
  var_bits_t half_bits;
  var_bits_t half_ll_bits;
  var_bits_t init_bits;
  logic [WORD_IDX_W-1:0] first_end;  // end of the segments of a flit, or of its first half

  assign first_end = i_pack_x8 ? FIRST_HALF_END : i_pack_end;
  var_bits_t var_bits_r;
  var_bits_t var_ll_bits_r;
  logic [1:0][COPIES-1:0] restart_copy_r;
  logic [1:0][COPIES-1:0] restart_ll_copy_r;
  logic [1:0][COPIES-1:0] restart_half_copy_r;
  logic [1:0][COPIES-1:0] init_copy_r;

  assign next_bits = var_bits_t'(next);
  assign next_ll_bits = var_bits_t'(next_ll);
  assign start_bits = var_bits_t'(new_pass(credit_held(next, var_r, '1, freed_r), first_end, 1'b0, 1'b0));
  assign start_ll_bits = var_bits_t'(new_pass(credit_held(next_ll, var_ll_r, ~(var_r.touched | var_ll_r.touched),
                                                           freed_r), first_end, 1'b1, 1'b0));
  assign half_bits = var_bits_t'(new_half(next, var_r, pass_end_r, 1'b0));
  assign half_ll_bits = var_bits_t'(new_half(next_ll, var_ll_r, pass_end_r, 1'b1));
  assign init_bits = var_bits_t'(new_pass(kd_var_t'('0), first_end, 1'b1, 1'b1));

  for (genvar v = 0; v < 2; v++) begin : g_variant
    for (genvar k = 0; k < COPIES; k++) begin : g_slice
      localparam int unsigned LO = k * SLICE_W;
      localparam int unsigned W = (LO + SLICE_W > VAR_W) ? VAR_W - LO : SLICE_W;
      logic go;
      logic [W-1:0] start_slice;
      logic [W-1:0] next_slice;
      logic [W-1:0] slice_r;

      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          restart_copy_r[v][k] <= 1'b0;
          restart_ll_copy_r[v][k] <= 1'b0;
          restart_half_copy_r[v][k] <= 1'b0;
          init_copy_r[v][k] <= 1'b0;
        end else begin
          restart_copy_r[v][k] <= restart_pre;
          restart_ll_copy_r[v][k] <= restart_ll_pre;
          restart_half_copy_r[v][k] <= half2_nxt;
          init_copy_r[v][k] <= i_init;
        end
      end

      assign go = restart_copy_r[v][k] && i_plan_en && !init_copy_r[v][k];
      always_comb begin
        case ({restart_ll_copy_r[v][k], restart_half_copy_r[v][k]})
          2'b00:   start_slice = start_bits[LO+:W];
          2'b01:   start_slice = half_bits[LO+:W];
          2'b10:   start_slice = start_ll_bits[LO+:W];
          default: start_slice = half_ll_bits[LO+:W];
        endcase
      end
      assign next_slice = (v == 0) ? next_bits[LO+:W] : next_ll_bits[LO+:W];

      // kept whole, so that the per-class copies of the beat room stay apart
      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) slice_r <= '0;
        else if (init_copy_r[v][k]) slice_r <= init_bits[LO+:W];
        else if (go) slice_r <= start_slice;
        else slice_r <= next_slice;
      end

      if (v == 0) begin : g_main
        assign var_bits_r[LO+:W] = slice_r;
      end else begin : g_ll
        assign var_ll_bits_r[LO+:W] = slice_r;
      end
    end
  end

  assign var_r = kd_var_t'(var_bits_r);
  assign var_ll_r = kd_var_t'(var_ll_bits_r);
  assign o_sent_msg = (consumed_r && take_ll_r) ? var_ll_r.msg : var_r.msg;

  // PLAN REGISTERS
  function automatic kd_seg_hdr_t bulk_hdr(input logic [2:0] cls, input logic som, input logic eom,
                                           input logic [5:0] words, input logic [1:0] bytes);
    kd_seg_hdr_t h;
    h = '0;
    h.kind = {1'b1, cls};
    h.som = som;
    h.eom = eom;
    h.length = eom ? 8'({words - 6'd1, 2'b00}) + 8'(bytes) + 8'd1 : 8'({words, 2'b00});
    return h;
  endfunction

  function automatic kd_seg_hdr_t null_hdr(input logic [5:0] words);
    kd_seg_hdr_t h;
    h = '0;
    h.kind = SK_NULL;
    h.length = 8'(words);
    return h;
  endfunction

  function automatic kd_plan_beat_t convert(input kd_raw_beat_t r);
    kd_plan_beat_t p;
    p = '0;
    p.valid = r.valid;
    p.first = r.first;
    p.cont_words = r.cont_words;
    p.cont_cls = r.cont_cls;
    p.s1_valid = r.s1_valid;
    p.s1_bulk = r.s1_bulk;
    p.s1_cls = r.s1_cls;
    p.s1_pos = r.s1_pos;
    p.s1_words = r.s1_words;
    p.s1_base = (r.cont_words != 5'd0 && r.s1_cls == r.cont_cls) ? r.cont_words : 5'd0;
    p.s1_hdr = r.s1_bulk ? bulk_hdr(r.s1_cls, r.s1_som, r.s1_eom, r.s1_len, r.s1_bytes) :
        null_hdr(r.s1_len);
    p.s2_valid = r.s2_valid;
    p.s2_bulk = r.s2_bulk;
    p.s2_cls = r.s2_cls;
    p.s2_pos = r.s1_pos + 4'd1 + 4'(r.s1_words);
    p.s2_words = r.s2_here;
    p.s2_base = ((r.cont_words != 5'd0 && r.s2_cls == r.cont_cls) ? r.cont_words : 5'd0) +
        ((r.s1_bulk && r.s2_cls == r.s1_cls) ? r.s1_words : 5'd0);
    p.s2_hdr = r.s2_bulk ? bulk_hdr(r.s2_cls, r.s2_som, 1'b0, 6'(r.s2_here) + r.s2_later, 2'd0) :
        null_hdr(6'(r.s2_here));
    for (int c = 0; c < NC; c++) begin
      p.take[c] = '0;
      if (r.valid && r.cont_cls == 3'(c)) p.take[c] = p.take[c] + r.cont_words;
      if (r.s1_valid && r.s1_bulk && r.s1_cls == 3'(c)) p.take[c] = p.take[c] + r.s1_words;
      if (r.s2_valid && r.s2_bulk && r.s2_cls == 3'(c)) p.take[c] = p.take[c] + r.s2_here;
    end
    if (!r.valid) p = '0;
    return p;
  endfunction

  // Beat of the plan from the picks of the previous cycle
  // verilator lint_off UNUSEDSIGNAL
  // The bookkeeping fields of the picks are not needed here.
  function automatic kd_raw_beat_t make_raw(input kd_pick_t k);
    kd_raw_beat_t r;
    logic [NC-1:0] one2;
    r = '0;
    one2 = k.one2_other | k.one2_same;
    r.valid = k.bulk;
    r.first = k.first_word;
    r.cont_words = k.cont_words;
    for (int c = 0; c < NC; c++) if (k.cont_cls[c]) r.cont_cls = r.cont_cls | 3'(c);
    r.s1_valid = k.bulk && (k.room != 5'd0);
    r.s1_bulk = (k.one1 != '0);
    r.s1_pos = k.head;
    r.s1_words = k.room - 5'd1;
    r.s1_len = 6'(k.room - 5'd1);
    r.s2_bulk = (one2 != '0);
    r.s2_later = k.later2;
    r.s2_som = (k.one2_same != '0);
    for (int c = 0; c < NC; c++) begin
      if (k.one1[c]) begin
        r.s1_cls = r.s1_cls | 3'(c);
        r.s1_words = k.here1[c];
        r.s1_len = k.len1[c];
        r.s1_som = k.som[c];
        r.s1_eom = k.eom1[c];
        r.s1_bytes = k.bytes[c];
        r.s2_valid = !k.fills1[c];
        r.s2_here = k.here2[c];
      end
      if (one2[c]) begin
        r.s2_cls = r.s2_cls | 3'(c);
        if (k.one2_other[c]) r.s2_som = k.som[c];
      end
    end
    return r;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  kd_plan_beat_t [FLIT_BEATS-1:0] plan_r;
  kd_plan_beat_t [FLIT_BEATS-1:0] plan_ll_r;
  kd_plan_beat_t plan_new;
  kd_plan_beat_t plan_ll_new;

  assign plan_new = convert(make_raw(var_r.pend));
  assign plan_ll_new = convert(make_raw(var_ll_r.pend));

  // Each beat register has its own write enable, made a cycle ahead from the pass counter
  logic [FLIT_BEATS-1:0] plan_we_r;
  logic [FLIT_BEATS-1:0] plan_ll_we_r;

  for (genvar b = 0; b < FLIT_BEATS; b++) begin : g_plan
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        plan_we_r[b] <= 1'b0;
        plan_ll_we_r[b] <= 1'b0;
      end else begin
        plan_we_r[b] <= step && (pass_beat_r == 2'(b));
        plan_ll_we_r[b] <= step_ll && (pass_beat_r == 2'(b));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        plan_r[b] <= '0;
        plan_ll_r[b] <= '0;
      end else begin
        if (plan_we_r[b]) plan_r[b] <= plan_new;
        if (b == 0) plan_ll_r[b] <= '0;
        else if (plan_ll_we_r[b]) plan_ll_r[b] <= plan_ll_new;
      end
    end
  end

  assign o_plan = plan_r;
  assign o_plan_ll = plan_ll_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NC; c++) begin : g_assert
    a_credit_never_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        8'(var_r.sent[c] - freed_r[c]) <= class_buf_lines(kd_class_e'(c)));
    a_credit_never_negative_ll :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        8'(var_ll_r.sent[c] - freed_r[c]) <= class_buf_lines(kd_class_e'(c)));
    a_lines_per_flit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        var_r.lines[c] <= 3'(MAX_LINES_PER_FLIT) && var_ll_r.lines[c] <= 3'(MAX_LINES_PER_FLIT));
    // Once a plan with LL is taken, the queues follow that variant and the other one lags them until
    // the next pass replaces it. Its offers are not used in that time for a class the two differ in.
    a_queued_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_desc0[c].exists && !(consumed_r && take_ll_r)
        |-> MSG_WORDS_W'(i_desc0[c].words - var_r.pos[c]) <= MSG_WORDS_W'(MSGQ_DEPTH * 16));
    a_take_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        plan_r[0].take[c] <= 5'd16 && plan_r[1].take[c] <= 5'd16 && plan_r[2].take[c] <= 5'd16 &&
        plan_r[3].take[c] <= 5'd16);
  end
  a_consume_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_consume |-> (i_consume_ll ? o_ready_ll : o_ready));
  // A second half is decided once, after it is planned or before its pass could start
  a_consume2_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume2 |-> o_ready2 || half2_r);
  a_half_not_taken_as_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> !pass_half_r && !half2_r);
  a_no_cont_at_flit_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && pass_beat_r == 2'd0 |-> !var_r.cont_valid);
  a_single_header_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      var_r.pend.valid && (var_r.pend.one2_other | var_r.pend.one2_same) != '0 |-> var_r.pend.one1 != '0);
`endif

endmodule
