// One beat of bulk planning for one variant: segment picks, offer updates and bookkeeping.
module kd_pack_beat
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // The clock and reset serve the assertions only.
    input logic i_clk,
    input logic i_rst_n,
    // verilator lint_on UNUSEDSIGNAL

    input kd_var_t i_state,

    // beat geometry
    input logic            i_step,        // plan a beat this cycle
    input logic            i_first_bulk,  // first bulk beat of the pass
    input logic [     1:0] i_beat,
    input logic [     4:0] i_words,       // bulk words in this beat
    input logic [2:0][5:0] i_later,       // words in the next one, two and three beats
    input logic [     1:0] i_beats_left,  // beats after this one
    input logic [     3:0] i_next_first,  // first bulk word of the next beat
    input logic [     4:0] i_next_words,
    input logic [     5:0] i_next_reach,  // data words after a header at its first word, to the packed end

    // refreshed offers
    input kd_class_offer_t [NUM_CLASSES-1:0] i_ref,
    input logic            [NUM_CLASSES-1:0] i_ref_ok,

    input logic [31:0] i_weights,
    input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] i_freed,  // peer's freed lines, mod 256

    output kd_var_t o_next
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned QUANTUM_SHIFT = 6;  // 64 words per unit of weight
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = -1024;

  kd_var_t st;
  assign st = i_state;

  // First requester at or after start, in rotation, one-hot: the first of the requesters at or after
  // the start followed by all of them, folded back onto eight classes
  function automatic logic [NC-1:0] pick(input logic [NC-1:0] req, input logic [NC-1:0] from_start);
    logic [2*NC-1:0] both;
    logic [2*NC-1:0] earlier;
    logic [2*NC-1:0] first;
    both = {req, req & from_start};
    earlier[0] = 1'b0;
    for (int i = 1; i < 2 * NC; i++) earlier[i] = earlier[i-1] | both[i-1];
    first = both & ~earlier;
    return first[NC-1:0] | first[2*NC-1:NC];
  endfunction

  function automatic logic [2:0] encode(input logic [NC-1:0] one);
    logic [2:0] result;
    result = '0;
    for (int i = 0; i < NC; i++) if (one[i]) result = result | 3'(i);
    return result;
  endfunction

  function automatic logic [3:0] weight(input logic [31:0] weights, input logic [2:0] cls);
    logic [3:0] w;
    w = weights[4*cls+:4];
    return (w == 4'd0) ? 4'd1 : w;
  endfunction

  // Receive lines a segment completes and starts
  function automatic logic [5:0] place_lines(input logic [3:0] offset, input logic [5:0] words,
                                             input logic eom);
    logic [6:0] stop;
    logic [2:0] completed;
    logic [2:0] started;
    stop = 7'(offset) + 7'(words);
    completed = 3'(stop[6:4]) + ((eom && stop[3:0] != 4'd0) ? 3'd1 : 3'd0);
    started = 3'((stop + 7'd15) >> 4) - ((offset != 4'd0) ? 3'd1 : 3'd0);
    return {completed, started};
  endfunction

  // Later beats a second segment may run into, leaving at least one word when the message would end.
  // Its words in this beat are taken at their most, three less than the room.
  function automatic logic [1:0] jump(input kd_offer_t offer, input logic [4:0] room,
                                      input logic [2:0][5:0] later, input logic [1:0] beats_left);
    logic signed [7:0] spare;
    logic [1:0] result;
    spare  = $signed({2'b00, offer.words}) - $signed(8'(offer.eom)) - $signed({3'b000, room}) + 8'sd3;
    result = 2'd0;
    for (int j = 1; j <= 3; j++) begin
      if (2'(j) <= beats_left && spare >= $signed({2'b00, later[j-1]})) result = 2'(j);
    end
    return result;
  endfunction

  logic plan_on;
  logic cont_fill;  // the running segment covers the whole beat

  assign plan_on = i_step && (i_first_bulk || st.has_bulk);
  assign cont_fill = st.cont_valid && (st.room[0] == 5'd0);

  // PER-CLASS CANDIDATES
  // Everything a class would need as the first or second segment is formed for all classes,
  // and the picks only select. Each class works from its own copy of the beat room.
  logic [NC-1:0][5:0] offer_words;
  logic [NC-1:0] offer_eom;
  logic [NC-1:0] elig1;
  logic [NC-1:0] capped1;
  logic [NC-1:0] fills1;
  logic [NC-1:0][5:0] len1;
  logic [NC-1:0][4:0] here1;
  logic [NC-1:0][5:0] cont1;
  logic [NC-1:0] eom1;
  logic [NC-1:0][4:0] here2;  // data words left in the beat for a second segment
  logic [NC-1:0] room2;  // a second segment with data fits after it
  logic [NC-1:0] self2;  // its next message may follow as the second segment
  logic [NC-1:0][1:0] jump_o;  // later beats a second segment from the current offer covers
  logic [NC-1:0][1:0] jump_n;  // the same from the next-message offer
  logic [NC-1:0] fill2;  // may be the second segment after any first one
  logic [NC-1:0][4:0] next_used;  // next beat, when the first segment runs into it
  logic [NC-1:0][4:0] next_room;
  logic [NC-1:0][5:0] next_reach;
  kd_bound_t [NC-1:0] bound_capped;  // bound left after a first segment cut at the packed end
  kd_bound_t [NC-1:0] bound_whole;  // bound left after a whole first segment without its end

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      logic [6:0] need0;
      logic [6:0] need1;
      need0 = 7'(st.room[c]) - 7'd2;
      need1 = 7'(st.room[c]) - 7'd1;
      offer_words[c] = st.offer[c].cur.words;
      offer_eom[c] = st.offer[c].cur.eom;
      elig1[c] = plan_on && (st.room[c] >= 5'd2) && (offer_words[c] != 6'd0) && !st.blocked[c];
      capped1[c] = offer_words[c] > st.reach[c];
      fills1[c] = 7'(offer_words[c]) >= need1;
      len1[c] = capped1[c] ? st.reach[c] : offer_words[c];
      here1[c] = fills1[c] ? 5'(need1) : 5'(offer_words[c]);
      cont1[c] = len1[c] - 6'(need1);
      eom1[c] = offer_eom[c] && !capped1[c];
      here2[c] = 5'(need0 - 7'(offer_words[c]));
      room2[c] = 7'(offer_words[c]) + 7'd1 <= need0;
      self2[c] = eom1[c] && !(st.cont_valid && st.cont_cls[c]) &&
          (st.offer[c].next_cur.words != 6'd0) && !st.blocked[c] &&
          (7'(offer_words[c]) + 7'(st.offer[c].next_cur.words) >= need0 + 7'(st.offer[c].next_cur.eom));
      jump_o[c] = jump(st.offer[c].cur, st.room[c], i_later, i_beats_left);
      jump_n[c] = jump(st.offer[c].next_cur, st.room[c], i_later, i_beats_left);
      // another class fills what any first segment leaves, three words less than the room
      fill2[c] = (st.offer[c].cur.words != 6'd0) && !st.blocked[c] &&
          (7'(st.offer[c].cur.words) + 7'd1 >= need0 + 7'(st.offer[c].cur.eom));
      next_used[c] = (cont1[c] > 6'(i_next_words)) ? i_next_words : 5'(cont1[c]);
      next_room[c] = i_next_words - next_used[c];
      next_reach[c] = i_next_reach - 6'(next_used[c]);
      bound_capped[c] = st.offer[c].bound;
      bound_capped[c].words = st.offer[c].bound.words - 8'(st.reach[c]);
      bound_whole[c] = st.offer[c].bound;
      bound_whole[c].words = st.offer[c].bound.words - 8'(offer_words[c]);
    end
  end

  // PICKS
  // The turn holder goes first while it leads and has an offer, and the fill holder in its place
  // while it waits for credit. Otherwise, and for the second segment, the picks run in a fill
  // rotation that only the fills advance, so the space the leader leaves goes round the other
  // classes and not to the class after the leader. The second pick is found for every possible
  // first pick; the first one only selects.
  logic [NC-1:0] holder;  // one-hot
  logic [NC-1:0] turn_holds;  // deficit left
  logic holder_live;  // deficit left, or a quantum on its way
  logic lead;
  logic lead_hit;
  logic [NC-1:0] leader;
  logic [NC-1:0] next_holder;  // one-hot
  logic turn_pass;
  logic fill_mode;  // the holder waits for credit
  logic [NC-1:0] fill_leader;  // one-hot
  logic [NC-1:0] one1;
  logic have1;
  logic [NC-1:0][NC-1:0] given2;
  logic [NC-1:0] one2;
  logic [NC-1:0] one2_other;  // second segment of another class
  logic [NC-1:0] one2_same;  // second segment of the first class, its next message
  logic have2;
  logic same2;
  logic [2:0] cls2;
  logic [NC-1:0] cont2_o;  // a second segment from the current offer runs into the next beat
  logic [NC-1:0] cont2_n;
  logic [NC-1:0][5:0] later_o;  // its words after this beat
  logic [NC-1:0][5:0] later_n;
  logic cont2;
  logic [5:0] later2;
  logic capped2;

  for (genvar c = 0; c < NC; c++) begin : g_holds
    assign turn_holds[c] = (st.turn == 3'(c)) && ($signed(st.deficit[c]) > 0);
  end

  // The quantum of a new holder reaches its deficit two cycles after the pass. A turn that passes
  // at the first bulk beat hands that beat to the new holder, which is found from registers only.
  assign holder = NC'(1) << st.turn;
  assign holder_live = (turn_holds != '0) || st.pend.turn_pass || st.charge_turn_pass;
  assign lead = st.first_open || holder_live;
  assign leader = turn_pass ? next_holder : (fill_mode ? fill_leader : holder);
  assign lead_hit = lead && ((elig1 & leader) != '0);
  assign one1 = lead_hit ? leader : pick(elig1, st.rotate);
  assign have1 = (one1 != '0);

  always_comb begin
    for (int a = 0; a < NC; a++) begin
      logic [NC-1:0] others;
      others = room2[a] ? fill2 : '0;
      others[a] = 1'b0;
      given2[a] = pick(others, st.rotate);
      if (room2[a] && self2[a] && (others == '0 || turn_holds[a])) given2[a] = NC'(1) << a;
      cont2_o[a] = (jump_o[a] != 2'd0);
      cont2_n[a] = (jump_n[a] != 2'd0);
      later_o[a] = cont2_o[a] ? i_later[jump_o[a]-2'd1] : 6'd0;
      later_n[a] = cont2_n[a] ? i_later[jump_n[a]-2'd1] : 6'd0;
    end
    one2_other = '0;
    one2_same  = '0;
    for (int a = 0; a < NC; a++) begin
      if (one1[a]) begin
        one2_other = one2_other | (given2[a] & ~(NC'(1) << a));
        one2_same[a] = given2[a][a];
      end
    end
    cont2 = 1'b0;
    later2 = '0;
    capped2 = 1'b0;
    for (int c = 0; c < NC; c++) begin
      if (one2_other[c]) begin
        cont2 = cont2 | cont2_o[c];
        later2 = later2 | later_o[c];
        capped2 = capped2 | (jump_o[c] == i_beats_left);
      end
      if (one2_same[c]) begin
        cont2 = cont2 | cont2_n[c];
        later2 = later2 | later_n[c];
        capped2 = capped2 | (jump_n[c] == i_beats_left);
      end
    end
  end

  assign one2 = one2_other | one2_same;
  assign have2 = (one2 != '0);
  assign same2 = (one2_same != '0);
  assign cls2 = encode(one2);

  // Classes after a one-hot pick, where the next rotation starts
  function automatic logic [NC-1:0] after(input logic [NC-1:0] one);
    logic [NC-1:0] result;
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < NC; i++) begin
      result[i] = seen;
      seen = seen || one[i];
    end
    return result;
  endfunction

  // TURN
  // The turn passes when the holder's deficit is spent or nothing of it is queued. A holder that
  // waits only for credit keeps the turn and its deficit, and the fill turn moves on among the other
  // classes meanwhile. The turn moves to the next class with words on offer, or after a fill turn
  // back to the fill holder while its quantum lasts, and on from there.
  logic holder_idle;
  logic holder_spent;
  logic holder_waits;  // words queued, none within credit
  logic fill_holds;  // the fill holder has deficit left
  logic [NC-1:0] waiting;
  logic [NC-1:0] turn_after;
  logic [NC-1:0] fill_after;
  logic [NC-1:0] fill_from;  // the fill holder and the classes after it
  logic [NC-1:0] turn_from;
  logic turn_resume;
  logic [2:0] turn_new;

  for (genvar c = 0; c < NC; c++) begin : g_waiting
    assign waiting[c] = offer_words[c] != 6'd0;
  end
  assign turn_after = ~((NC'(2) << st.turn) - NC'(1));
  assign fill_after = ~((NC'(2) << st.fill_turn) - NC'(1));
  assign fill_from = ~((NC'(1) << st.fill_turn) - NC'(1));
  assign fill_holds = $signed(st.deficit[st.fill_turn]) > 0;
  assign turn_from = !st.fill_ran ? turn_after : (fill_holds ? fill_from : fill_after);
  assign next_holder = pick(waiting, turn_from);
  assign turn_new = encode(next_holder);
  assign turn_resume = st.fill_ran && fill_holds && waiting[st.fill_turn];
  assign holder_idle = (offer_words[st.turn] == 6'd0) && !st.offer[st.turn].queued;
  assign holder_spent = $signed(st.deficit[st.turn]) <= 0;
  assign holder_waits = holder_live && st.offer[st.turn].queued && (st.offer[st.turn].bound.words == 8'd0);

  // A beat planned again after an empty pass still sees the last pass in flight and keeps the turn.
  // A fill quantum still in flight holds the turn back too, or the fill holder would be passed over
  // and keep it.
  assign turn_pass = plan_on && i_first_bulk && (waiting != '0) && !st.pend.turn_pass &&
      !st.charge_turn_pass && !st.pend.fill_pass && !st.charge_fill_pass && (holder_idle || holder_spent);

  // FILL TURN
  // While the holder waits for credit, a second turn runs among the other classes in the order of
  // the turn, from the class after the holder, and gives each a quantum, so that they share the space
  // by weight. It passes at the first bulk beat of a flit, like the turn, and its new holder leads
  // that beat. A fill holder that passes with nothing on offer loses what is left of its deficit.
  logic [NC-1:0] fill_holder;  // one-hot
  logic [NC-1:0] fill_waiting;
  logic [NC-1:0] fill_next;  // one-hot
  logic [2:0] fill_new;
  logic fill_drop;  // nothing of the fill holder on offer
  logic fill_pass;

  assign fill_mode = holder_waits;
  assign fill_holder = NC'(1) << st.fill_turn;
  assign fill_waiting = waiting & ~holder;
  assign fill_next = pick(fill_waiting, st.fill_ran ? fill_after : turn_after);
  assign fill_new = encode(fill_next);
  assign fill_drop = !waiting[st.fill_turn];
  assign fill_pass = plan_on && i_first_bulk && fill_mode && (fill_waiting != '0) && !st.pend.turn_pass &&
      !st.charge_turn_pass && !st.pend.fill_pass && !st.charge_fill_pass &&
      (!st.fill_ran || !fill_holds || fill_drop);
  assign fill_leader = fill_pass ? fill_next : fill_holder;

  // NEXT STATE
  kd_var_t nx;

  always_comb begin
    logic [5:0] lazy_words;
    logic [5:0] fill_rem;
    logic [4:0] fill_used;
    logic runs1;  // the first segment runs into the next beat
    logic [5:0] sel_rem;
    logic [4:0] sel_used;
    logic [4:0] sel_room;
    logic [5:0] sel_reach;
    logic [3:0] sel_head;
    logic [4:0] room_nxt;
    logic [5:0] reach_nxt;
    nx = st;

    // continuation and room of the next beat, from candidates formed for every first pick
    fill_rem = st.cont_rem - 6'(i_words);
    fill_used = (fill_rem > 6'(i_next_words)) ? i_next_words : 5'(fill_rem);
    runs1 = 1'b0;
    sel_rem = '0;
    sel_used = '0;
    sel_room = '0;
    sel_reach = '0;
    sel_head = '0;
    for (int a = 0; a < NC; a++) begin
      if (one1[a]) begin
        runs1 = runs1 | (fills1[a] && cont1[a] != 6'd0);
        sel_rem = sel_rem | cont1[a];
        sel_used = sel_used | next_used[a];
        sel_room = sel_room | next_room[a];
        sel_reach = sel_reach | next_reach[a];
        sel_head = sel_head | (i_next_first + 4'(next_used[a]));
      end
    end
    room_nxt = i_next_words;
    reach_nxt = i_next_reach;
    nx.head = i_next_first;
    nx.cont_used = '0;
    if (i_step) begin
      nx.cont_valid = 1'b0;
      if (cont_fill) begin
        nx.cont_rem   = fill_rem;
        nx.cont_valid = (fill_rem != 6'd0);
        nx.cont_used  = fill_used;
        room_nxt      = i_next_words - fill_used;
        reach_nxt     = i_next_reach - 6'(fill_used);
        nx.head       = i_next_first + 4'(fill_used);
      end else if (cont2) begin
        nx.cont_valid = 1'b1;
        nx.cont_cls   = one2;
        nx.cont_rem   = later2;
        nx.cont_used  = i_next_words;
        nx.head       = i_next_first + 4'(i_next_words);
        room_nxt      = '0;
      end else if (runs1) begin
        nx.cont_valid = 1'b1;
        nx.cont_cls   = one1;
        nx.cont_rem   = sel_rem;
        nx.cont_used  = sel_used;
        room_nxt      = sel_room;
        reach_nxt     = sel_reach;
        nx.head       = sel_head;
      end
    end
    for (int c = 0; c < NC; c++) begin
      nx.room[c]  = room_nxt;
      nx.reach[c] = reach_nxt;
    end
    if (i_step) begin
      if (i_first_bulk) nx.has_bulk = have1;
      nx.first_open = (i_first_bulk || st.first_open) && !have1;
      if (one2_other != '0) nx.rotate = after(one2_other);
      else if (have1 && !lead_hit) nx.rotate = after(one1);
      if (turn_pass) begin
        nx.turn = turn_new;
        nx.fill_ran = 1'b0;
      end
      if (fill_pass) begin
        nx.fill_turn = fill_new;
        nx.fill_ran = 1'b1;
      end
    end

    // second segment settles next cycle
    nx.lazy = '0;
    nx.blocked = '0;
    if (have2) begin
      nx.lazy.valid = 1'b1;
      nx.lazy.cls = cls2;
      nx.lazy.same = same2;
      nx.lazy.capped = capped2;
      nx.lazy.later = later2;
      for (int c = 0; c < NC; c++) begin
        if (one1[c]) nx.lazy.here = here2[c];
        if (one2[c]) begin
          nx.lazy.offer = one2_same[c] ? st.offer[c].next_cur : st.offer[c].cur;
          nx.lazy.bound = one2_same[c] ? st.offer[c].next_bound : st.offer[c].bound;
          nx.blocked[c] = !cont2;
        end
      end
    end

    // offers
    lazy_words = 6'(st.lazy.here) + st.lazy.later;
    for (int c = 0; c < NC; c++) begin
      if (one1[c] || one2[c]) begin
        nx.hold[c] = HOLD_W'(REFRESH_CYCLES);
        nx.touched[c] = 1'b1;
      end else if (st.hold[c] != '0) begin
        nx.hold[c] = st.hold[c] - HOLD_W'(1);
      end

      if (one1[c]) begin
        nx.offer[c].som = 1'b0;
        if (capped1[c]) begin
          nx.offer[c].cur   = '0;
          nx.offer[c].bound = bound_capped[c];
          nx.offer[c].fresh = fresh_offer(bound_capped[c]);
        end else if (eom1[c]) begin
          nx.offer[c].cur        = st.offer[c].next_cur;
          nx.offer[c].fresh      = fresh_offer(st.offer[c].next_bound);
          nx.offer[c].bound      = st.offer[c].next_bound;
          nx.offer[c].som        = 1'b1;
          nx.offer[c].bytes      = st.offer[c].next_bytes;
          nx.offer[c].next_cur   = '0;
          nx.offer[c].next_fresh = '0;
          nx.offer[c].next_bound = '0;
        end else begin
          nx.offer[c].cur   = '0;
          nx.offer[c].bound = bound_whole[c];
          nx.offer[c].fresh = fresh_offer(bound_whole[c]);
        end
      end else if (st.lazy.valid && st.lazy.cls == 3'(c)) begin
        nx.offer[c].som = 1'b0;
        nx.offer[c].bound = st.lazy.bound;
        nx.offer[c].bound.words = st.lazy.bound.words - 8'(lazy_words);
        nx.offer[c].fresh = fresh_offer(nx.offer[c].bound);
        if (st.lazy.crossed) begin
          nx.offer[c].cur = nx.offer[c].fresh;
        end else if (st.lazy.capped) begin
          nx.offer[c].cur = '0;
        end else begin
          nx.offer[c].cur.words = st.lazy.offer.words - lazy_words;
          nx.offer[c].cur.eom   = st.lazy.offer.eom;
        end
      end else if (i_ref_ok[c] && st.hold[c] == '0) begin
        // a class just placed second takes it too; its lazy update follows before any use
        nx.offer[c] = i_ref[c];
      end
    end
  end

  // BOOKKEEPING
  // Applies the picks of the previous cycle.
  always_comb begin
    logic [4:0] here2_first;
    o_next = nx;
    o_next.pend.valid = i_step;
    o_next.pend.beat = i_beat;
    o_next.pend.first = i_first_bulk;
    o_next.pend.old = 1'b0;
    o_next.pend.bulk = plan_on;
    o_next.pend.first_word = st.head - 4'(st.cont_used);
    o_next.pend.head = st.head;
    o_next.pend.room = st.room[0];
    o_next.pend.cont_words = st.cont_valid ? st.cont_used : 5'd0;
    o_next.pend.cont_cls = st.cont_cls;
    o_next.pend.one1 = one1;
    o_next.pend.one2_other = one2_other;
    o_next.pend.one2_same = one2_same;
    o_next.pend.later2 = later2;
    o_next.pend.turn_pass = turn_pass;
    o_next.pend.turn_idle = holder_idle;
    o_next.pend.turn_waits = holder_waits;
    o_next.pend.turn_resume = turn_resume;
    o_next.pend.turn = st.turn;
    o_next.pend.turn_new = turn_new;
    o_next.charge_turn_pass = st.pend.turn_pass;
    o_next.charge_turn_idle = st.pend.turn_pass && st.pend.turn_idle;
    o_next.charge_turn_waits = st.pend.turn_waits;
    o_next.charge_turn = st.pend.turn;
    o_next.charge_turn_new = st.pend.turn_new;
    o_next.charge_turn_resume = st.pend.turn_resume;
    o_next.pend.fill_pass = fill_pass;
    o_next.pend.fill_drop = st.fill_ran && (fill_pass || turn_pass) && fill_drop;
    o_next.pend.fill_turn = st.fill_turn;
    o_next.pend.fill_new = fill_new;
    o_next.charge_fill_pass = st.pend.fill_pass;
    o_next.charge_fill_drop = st.pend.fill_drop;
    o_next.charge_fill_turn = st.pend.fill_turn;
    o_next.charge_fill_new = st.pend.fill_new;
    for (int c = 0; c < NC; c++) begin
      o_next.pend.len1[c] = len1[c];
      o_next.pend.here1[c] = here1[c];
      o_next.pend.eom1[c] = eom1[c];
      o_next.pend.fills1[c] = fills1[c];
      o_next.pend.here2[c] = here2[c];
      o_next.pend.som[c] = st.offer[c].som;
      o_next.pend.bytes[c] = st.offer[c].bytes;
    end

    here2_first = '0;
    for (int a = 0; a < NC; a++) if (st.pend.one1[a]) here2_first = here2_first | st.pend.here2[a];

    for (int c = 0; c < NC; c++) begin
      logic [5:0] lines1;
      logic [5:0] lines2;
      logic [MSG_WORDS_W-1:0] pos;
      logic [5:0] words2;
      logic signed [DEFICIT_W:0] deficit;
      logic signed [DEFICIT_W:0] quantum;
      logic [6:0] charge;
      logic alone;
      logic beside_wait;  // charged while the holder waits for credit
      pos = st.pos[c];
      charge = '0;
      words2 = 6'(here2_first) + st.pend.later2;
      lines1 = place_lines(pos[3:0], st.pend.len1[c], st.pend.eom1[c]);
      if (st.pend.one1[c]) begin
        o_next.sent[c] = o_next.sent[c] + CREDIT_W'(lines1[2:0]);
        if (!st.pend.old) o_next.lines[c] = o_next.lines[c] + lines1[5:3];
        charge = 7'(st.pend.len1[c]);
        if (st.pend.eom1[c]) begin
          pos = '0;
          o_next.mid[c] = 1'b0;
          o_next.msg[c] = st.msg[c] + MSG_PTR_W'(1);
        end else begin
          pos = pos + MSG_WORDS_W'(st.pend.len1[c]);
          o_next.mid[c] = 1'b1;
        end
      end
      lines2 = place_lines(pos[3:0], words2, 1'b0);
      if (st.pend.one2_other[c] || st.pend.one2_same[c]) begin
        o_next.sent[c] = o_next.sent[c] + CREDIT_W'(lines2[2:0]);
        if (!st.pend.old) o_next.lines[c] = o_next.lines[c] + lines2[5:3];
        charge = charge + 7'(words2);
        pos = pos + MSG_WORDS_W'(words2);
        o_next.mid[c] = 1'b1;
      end
      o_next.pos[c] = pos;
      o_next.credit[c] = class_buf_lines(kd_class_e'(c)) - (o_next.sent[c] - i_freed[c]);

      o_next.charge[c] = charge;

      // deficit round robin, a cycle behind the placements
      quantum = (DEFICIT_W + 1)'({weight(i_weights, 3'(c)), QUANTUM_SHIFT'(0)});
      deficit = (DEFICIT_W + 1)'($signed(st.deficit[c])) - (DEFICIT_W + 1)'(st.charge[c]);
      if (st.charge_turn_idle && st.charge_turn == 3'(c) && deficit > 0) deficit = '0;
      if (st.charge_fill_drop && st.charge_fill_turn == 3'(c) && deficit > 0) deficit = '0;
      if (st.charge_turn_pass && !st.charge_turn_resume && st.charge_turn_new == 3'(c))
        deficit = deficit + quantum;
      if (st.charge_fill_pass && st.charge_fill_new == 3'(c)) deficit = deficit + quantum;
      // A class with no other class on offer, or one that fills beside a holder waiting for credit,
      // builds debt only short of one quantum, so that its next turn leads. Without it the classes
      // that filled beside a long credit stall would lead a single flit per turn for many rounds once
      // the holder's credit comes back.
      alone = (waiting & ~(NC'(1) << c)) == '0;
      beside_wait = st.charge_turn_waits && (st.charge[c] != '0) && (st.charge_turn != 3'(c));
      if ((alone || beside_wait) && deficit <= -quantum) deficit = (DEFICIT_W + 1)'(1) - quantum;
      if (deficit < (DEFICIT_W + 1)'(DEFICIT_FLOOR)) deficit = (DEFICIT_W + 1)'(DEFICIT_FLOOR);
      o_next.deficit[c] = DEFICIT_W'(deficit);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(one1));
  a_one_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(one2) && (have2 -> have1));
  // at most two fragments of one class in a beat, a continued segment counted
  a_two_fragments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(st.cont_valid && !cont_fill && (st.cont_cls & one1 & one2) != '0));
  a_same_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) same2 |-> ((one1 & eom1) != '0));
  a_no_pick_in_covered_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cont_fill |-> !have1);
  a_room_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st.room == {NC{st.room[0]}} && st.reach == {NC{st.reach[0]}});
  // the fill holder leads only in place of a holder that can place nothing
  a_wait_no_holder_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_mode |-> (elig1 & holder) == '0);
  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill_pass && turn_pass));
  a_fill_not_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) st.fill_ran |-> st.fill_turn != st.turn);
  // no deficit grows past one quantum of the largest weight; a second quantum given to a class of
  // weight 7 or less stays within that bound and is not caught here
  for (genvar c = 0; c < NC; c++) begin : g_claim
    a_one_quantum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $signed(st.deficit[c]) <= $signed(DEFICIT_W'(15 << QUANTUM_SHIFT)));
  end

  // SERVICE BOUND
  // The bound of the interface specification, counted in flits whose first bulk beat places bulk, so
  // idle, control and replayed flits are left out. B is taken with LL in beat 0 and the window. A
  // placement in either variant restarts the count, since both variants start each pass from the plan
  // taken. A wait in which some class places a whole message in one segment is not checked.
  localparam int unsigned LINE_WORDS_FLOOR = 49;  // fewest words before a fifth line is written
  localparam int unsigned BOUND_ENTRY_W = 8;
  localparam int unsigned TABLE_W = 2 * 4 * 16 * BOUND_ENTRY_W;

  function automatic int unsigned least_words(input bit x8, input int unsigned parity);
    int unsigned bulk_end;
    int unsigned area;
    int unsigned words;
    bulk_end = FLIT_WORDS - 2 - 4 * parity;
    area = x8 ? bulk_end - 31 : bulk_end - 15;
    words = area - (x8 ? 2 : 1) - 1;
    return (words < LINE_WORDS_FLOOR) ? words : LINE_WORDS_FLOOR;
  endfunction

  // Turn slots by {x8, FEC mode, weight}, zero for weight 0
  function automatic logic [TABLE_W-1:0] turn_table();
    logic [TABLE_W-1:0] table_bits;
    table_bits = '0;
    for (int x8 = 0; x8 < 2; x8++) begin
      for (int parity = 0; parity < 3; parity++) begin
        for (int w = 1; w < 16; w++) begin
          int unsigned covered;
          int unsigned slots;
          covered = 0;
          slots = 2;
          while (covered < 64 * w) begin
            covered += least_words(x8 != 0, parity);
            slots++;
          end
          table_bits[((x8*4+parity)*16+w)*BOUND_ENTRY_W+:BOUND_ENTRY_W] = BOUND_ENTRY_W'(slots);
        end
      end
    end
    return table_bits;
  endfunction

  localparam logic [TABLE_W-1:0] TURN_SLOTS = turn_table();

  function automatic logic [9:0] turn_slots(input logic x8, input logic [1:0] parity, input logic [3:0] w);
    return 10'(TURN_SLOTS[{x8, parity, w}*BOUND_ENTRY_W+:BOUND_ENTRY_W]);
  endfunction

  logic geo_x8_r;
  logic [1:0] geo_parity_r;
  logic geo_x8;
  logic [1:0] geo_parity;
  logic [31:0] weights_r;
  logic [NC-1:0][MSG_WORDS_W-1:0] pos_r;
  logic [NC-1:0][MSG_PTR_W-1:0] msg_r;
  logic [NC-1:0][9:0] bound_wait_r;  // flits since the class became ready
  logic [NC-1:0][NC-1:0][3:0] claim_r;  // largest weight of each competing class
  logic [NC-1:0][3:0] stall_claim_r;  // largest weight of a holder waiting for credit
  logic [NC-1:0] short_seen_r;
  logic [NC-1:0][3:0] claim;
  logic [NC-1:0] ready;
  logic [NC-1:0] restart_wait;
  logic [NC-1:0][9:0] bound_limit;
  logic flit_counted;
  logic whole_message;
  logic turn_stalled_r;  // the holder has waited for credit in this turn
  logic turn_stalled;

  always_comb begin
    geo_x8 = geo_x8_r;
    geo_parity = geo_parity_r;
    if (i_step) begin
      geo_x8 = (3'(i_beat) + 3'(i_beats_left)) == 3'd1;
      if (i_beats_left == 2'd0 && i_words != 5'd16)
        geo_parity = (i_words == 5'd15) ? 2'd0 : ((i_words == 5'd11) ? 2'd1 : 2'd2);
    end
  end

  assign flit_counted = i_step && i_first_bulk && have1;
  assign turn_stalled = turn_stalled_r || fill_mode;

  always_comb begin
    whole_message = 1'b0;
    for (int c = 0; c < NC; c++) begin
      logic [DEFICIT_W-1:0] units;
      if (one1[c] && eom1[c] && st.offer[c].som) whole_message = 1'b1;
      units = ($signed(st.deficit[c]) > 0) ? (st.deficit[c] + DEFICIT_W'(63)) >> QUANTUM_SHIFT : '0;
      claim[c] = weight(i_weights, 3'(c));
      if (units > DEFICIT_W'(claim[c])) claim[c] = (units > DEFICIT_W'(15)) ? 4'd15 : 4'(units);
      ready[c] = st.offer[c].queued && (st.offer[c].bound.words != 8'd0);
      restart_wait[c] = !ready[c] || one1[c] || one2[c] || (st.pos[c] != pos_r[c]) || (st.msg[c] != msg_r[c]) ||
          (i_weights != weights_r) || (geo_x8 != geo_x8_r) || (geo_parity != geo_parity_r);
    end
    for (int c = 0; c < NC; c++) begin
      bound_limit[c] = 10'd2 + turn_slots(geo_x8_r, geo_parity_r, stall_claim_r[c]);
      for (int i = 0; i < NC; i++) begin
        if (i != c) bound_limit[c] = bound_limit[c] + turn_slots(geo_x8_r, geo_parity_r, claim_r[c][i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geo_x8_r <= 1'b0;
      geo_parity_r <= '0;
      weights_r <= '0;
      turn_stalled_r <= 1'b0;
      pos_r <= '0;
      msg_r <= '0;
      bound_wait_r <= '0;
      claim_r <= '0;
      stall_claim_r <= '0;
      short_seen_r <= '0;
    end else begin
      geo_x8_r <= geo_x8;
      geo_parity_r <= geo_parity;
      weights_r <= i_weights;
      if (turn_pass) turn_stalled_r <= 1'b0;
      else if (fill_mode) turn_stalled_r <= 1'b1;
      pos_r <= st.pos;
      msg_r <= st.msg;
      for (int c = 0; c < NC; c++) begin
        if (restart_wait[c]) begin
          bound_wait_r[c] <= '0;
          claim_r[c] <= '0;
          stall_claim_r[c] <= '0;
          short_seen_r[c] <= 1'b0;
        end else begin
          if (flit_counted && bound_wait_r[c] != '1) bound_wait_r[c] <= bound_wait_r[c] + 10'd1;
          for (int i = 0; i < NC; i++) begin
            if (ready[i] && claim[i] > claim_r[c][i]) claim_r[c][i] <= claim[i];
          end
          if (turn_stalled && claim[st.turn] > stall_claim_r[c]) stall_claim_r[c] <= claim[st.turn];
          if (whole_message) short_seen_r[c] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_service
    a_service_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !short_seen_r[c] |-> bound_wait_r[c] <= bound_limit[c])
    else $error("class %0d ready for %0d flits without a placement, bound %0d", c, bound_wait_r[c], bound_limit[c]);
  end
`endif

endmodule
