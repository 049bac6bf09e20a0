// One beat of bulk planning for one variant: segment picks, offer updates and bookkeeping.
module kd_pack_beat
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input kd_var_t i_state,

    // beat geometry
    input logic            i_step,        // plan a beat this cycle
    input logic            i_first_bulk,  // first bulk beat of the pass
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

    output kd_var_t      o_next,
    output kd_raw_beat_t o_raw
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned QUANTUM_SHIFT = 6;  // 64 words per unit of weight
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = -1024;

  kd_var_t st;
  assign st = i_state;

  // First requester at or after start, in rotation, one-hot
  function automatic logic [NC-1:0] pick(input logic [NC-1:0] req, input logic [NC-1:0] from_start);
    logic [NC-1:0] late;
    logic [NC-1:0] pool;
    logic [NC-1:0] result;
    logic seen;
    late = req & from_start;
    pool = (late != '0) ? late : req;
    result = '0;
    seen = 1'b0;
    for (int i = 0; i < NC; i++) begin
      result[i] = pool[i] && !seen;
      seen = seen || pool[i];
    end
    return result;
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
  logic [NC-1:0][NC-1:0] pair_ok;  // [first][second]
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
      self2[c] = eom1[c] && !(st.cont_valid && st.cont_cls == 3'(c)) &&
          (st.offer[c].next_cur.words != 6'd0) && !st.blocked[c] &&
          (7'(offer_words[c]) + 7'(st.offer[c].next_cur.words) >= need0 + 7'(st.offer[c].next_cur.eom));
      jump_o[c] = jump(st.offer[c].cur, st.room[c], i_later, i_beats_left);
      jump_n[c] = jump(st.offer[c].next_cur, st.room[c], i_later, i_beats_left);
      for (int b = 0; b < NC; b++) begin
        if (b == c) begin
          pair_ok[c][b] = self2[c] && room2[c];
        end else begin
          pair_ok[c][b] = room2[c] && (st.offer[b].cur.words != 6'd0) && !st.blocked[b] &&
              (7'(offer_words[c]) + 7'(st.offer[b].cur.words) >= need0 + 7'(st.offer[b].cur.eom));
        end
      end
      next_used[c] = (cont1[c] > 6'(i_next_words)) ? i_next_words : 5'(cont1[c]);
      next_room[c] = i_next_words - next_used[c];
      next_reach[c] = i_next_reach - 6'(next_used[c]);
      bound_capped[c].words = st.offer[c].bound.words - 8'(st.reach[c]);
      bound_capped[c].eom = st.offer[c].bound.eom;
      bound_whole[c].words = st.offer[c].bound.words - 8'(offer_words[c]);
      bound_whole[c].eom = st.offer[c].bound.eom;
    end
  end

  // PICKS
  // The second pick is found for every possible first pick; the first one only selects. The first
  // pick leads in rotation, so one start serves both, and its own next message comes last.
  logic [NC-1:0] from_start;
  logic [NC-1:0] one1;
  logic have1;
  logic [NC-1:0][NC-1:0] given2;
  logic [NC-1:0] one2;
  logic [NC-1:0] one2_other;  // second segment of another class
  logic [NC-1:0] one2_same;  // second segment of the first class, its next message
  logic have2;
  logic same2;
  logic [2:0] cls1;
  logic [2:0] cls2;
  logic [NC-1:0] cont2_o;  // a second segment from the current offer runs into the next beat
  logic [NC-1:0] cont2_n;
  logic [NC-1:0][5:0] later_o;  // its words after this beat
  logic [NC-1:0][5:0] later_n;
  logic cont2;
  logic [5:0] later2;
  logic capped2;

  assign from_start = st.first_open ? st.turn_from : st.rotate;
  assign one1 = pick(elig1, from_start);
  assign have1 = (one1 != '0);

  always_comb begin
    for (int a = 0; a < NC; a++) begin
      logic [NC-1:0] others;
      others = pair_ok[a];
      others[a] = 1'b0;
      given2[a] = pick(others, from_start);
      if (others == '0 && pair_ok[a][a]) given2[a][a] = 1'b1;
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
  assign cls1 = encode(one1);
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
  logic turn_pass;

  assign turn_pass = plan_on && i_first_bulk && have1 &&
      (offer_words[st.turn] == 6'd0 || $signed(st.deficit[st.turn]) <= 0);

  // RAW PLAN
  always_comb begin
    o_raw = '0;
    o_raw.valid = plan_on;
    o_raw.first = st.head - 4'(st.cont_used);
    o_raw.cont_words = st.cont_valid ? st.cont_used : 5'd0;
    o_raw.cont_cls = st.cont_cls;
    o_raw.s1_valid = plan_on && !cont_fill;
    o_raw.s1_bulk = have1;
    o_raw.s1_cls = cls1;
    o_raw.s1_pos = st.head;
    o_raw.s1_words = 5'(st.room[0] - 5'd1);
    o_raw.s1_len = 6'(st.room[0] - 5'd1);
    for (int c = 0; c < NC; c++) begin
      if (one1[c]) begin
        o_raw.s1_words = here1[c];
        o_raw.s1_len = len1[c];
        o_raw.s1_som = st.offer[c].som;
        o_raw.s1_eom = eom1[c];
        o_raw.s1_bytes = st.offer[c].bytes;
        o_raw.s2_valid = !fills1[c];
        o_raw.s2_here = here2[c];
      end
      if (one2[c]) o_raw.s2_som = same2 || st.offer[c].som;
    end
    o_raw.s2_bulk = have2;
    o_raw.s2_cls = cls2;
    o_raw.s2_later = later2;
  end

  // NEXT STATE
  kd_var_t nx;

  always_comb begin
    logic [5:0] lazy_words;
    logic [5:0] fill_rem;
    logic [4:0] fill_used;
    nx = st;

    // continuation and room of the next beat
    fill_rem = st.cont_rem - 6'(i_words);
    fill_used = (fill_rem > 6'(i_next_words)) ? i_next_words : 5'(fill_rem);
    for (int c = 0; c < NC; c++) begin
      nx.room[c]  = i_next_words;
      nx.reach[c] = i_next_reach;
    end
    nx.head = i_next_first;
    nx.cont_used = '0;
    if (i_step) begin
      nx.cont_valid = 1'b0;
      if (cont_fill) begin
        nx.cont_rem   = fill_rem;
        nx.cont_valid = (fill_rem != 6'd0);
        nx.cont_used  = fill_used;
        for (int c = 0; c < NC; c++) begin
          nx.room[c]  = i_next_words - fill_used;
          nx.reach[c] = i_next_reach - 6'(fill_used);
        end
        nx.head = i_next_first + 4'(fill_used);
      end else if (cont2) begin
        nx.cont_valid = 1'b1;
        nx.cont_cls   = cls2;
        nx.cont_rem   = later2;
        nx.cont_used  = i_next_words;
        nx.head       = i_next_first + 4'(i_next_words);
        for (int c = 0; c < NC; c++) nx.room[c] = '0;
      end else begin
        for (int a = 0; a < NC; a++) begin
          if (one1[a] && fills1[a] && cont1[a] != 6'd0) begin
            nx.cont_valid = 1'b1;
            nx.cont_cls   = 3'(a);
            nx.cont_rem   = cont1[a];
            nx.cont_used  = next_used[a];
            for (int c = 0; c < NC; c++) begin
              nx.room[c]  = next_room[a];
              nx.reach[c] = next_reach[a];
            end
            nx.head = i_next_first + 4'(next_used[a]);
          end
        end
      end
      if (i_first_bulk) nx.has_bulk = have1;
      nx.first_open = (i_first_bulk || st.first_open) && !have1;
      if (have2) nx.rotate = after(one2);
      else if (have1) nx.rotate = after(one1);
      if (turn_pass) begin
        nx.turn = st.turn + 3'd1;
        for (int c = 0; c < NC; c++) nx.turn_from[c] = (3'(c) > st.turn);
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
          nx.lazy.offer = same2 ? st.offer[c].next_cur : st.offer[c].cur;
          nx.lazy.bound = same2 ? st.offer[c].next_bound : st.offer[c].bound;
          nx.blocked[c] = !cont2;
        end
      end
    end

    // offers
    lazy_words = 6'(st.lazy.here) + st.lazy.later;
    for (int c = 0; c < NC; c++) begin
      if (one1[c] || one2[c]) begin
        nx.hold[c] = HOLD_W'(2);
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
        nx.offer[c].bound.words = st.lazy.bound.words - 8'(lazy_words);
        nx.offer[c].bound.eom = st.lazy.bound.eom;
        nx.offer[c].fresh = fresh_offer(nx.offer[c].bound);
        if (st.lazy.crossed) begin
          nx.offer[c].cur = nx.offer[c].fresh;
        end else if (st.lazy.capped) begin
          nx.offer[c].cur = '0;
        end else begin
          nx.offer[c].cur.words = st.lazy.offer.words - lazy_words;
          nx.offer[c].cur.eom   = st.lazy.offer.eom;
        end
      end else if (i_ref_ok[c] && st.hold[c] == '0 && !one2[c]) begin
        nx.offer[c] = i_ref[c];
      end
    end
  end

  // BOOKKEEPING
  // Applies the placement of the previous cycle.
  always_comb begin
    o_next = nx;
    o_next.pend = '0;
    o_next.pend.valid = i_step;
    o_next.pend.first = i_first_bulk;
    o_next.pend.s1 = have1;
    o_next.pend.s1_cls = cls1;
    o_next.pend.s2 = have2;
    o_next.pend.s2_cls = cls2;
    o_next.pend.s2_later = o_raw.s2_later;
    for (int c = 0; c < NC; c++) begin
      if (one1[c]) begin
        o_next.pend.s1_len  = len1[c];
        o_next.pend.s1_eom  = eom1[c];
        o_next.pend.s2_here = here2[c];
      end
    end
    o_next.pend.turn_pass = turn_pass;
    o_next.pend.turn = st.turn;

    for (int c = 0; c < NC; c++) begin
      logic [5:0] lines1;
      logic [5:0] lines2;
      logic [MSG_WORDS_W-1:0] pos;
      logic [5:0] words2;
      logic signed [DEFICIT_W:0] deficit;
      pos = st.pos[c];
      deficit = (DEFICIT_W + 1)'($signed(st.deficit[c]));
      words2 = 6'(st.pend.s2_here) + st.pend.s2_later;
      lines1 = place_lines(pos[3:0], st.pend.s1_len, st.pend.s1_eom);
      if (st.pend.s1 && st.pend.s1_cls == 3'(c)) begin
        o_next.sent[c] = o_next.sent[c] + CREDIT_W'(lines1[2:0]);
        if (!st.pend.old) o_next.lines[c] = o_next.lines[c] + lines1[5:3];
        deficit = deficit - (DEFICIT_W + 1)'(st.pend.s1_len);
        if (st.pend.s1_eom) begin
          pos = '0;
          o_next.mid[c] = 1'b0;
          o_next.msg[c] = st.msg[c] + MSG_PTR_W'(1);
        end else begin
          pos = pos + MSG_WORDS_W'(st.pend.s1_len);
          o_next.mid[c] = 1'b1;
        end
      end
      lines2 = place_lines(pos[3:0], words2, 1'b0);
      if (st.pend.s2 && st.pend.s2_cls == 3'(c)) begin
        o_next.sent[c] = o_next.sent[c] + CREDIT_W'(lines2[2:0]);
        if (!st.pend.old) o_next.lines[c] = o_next.lines[c] + lines2[5:3];
        deficit = deficit - (DEFICIT_W + 1)'(words2);
        pos = pos + MSG_WORDS_W'(words2);
        o_next.mid[c] = 1'b1;
      end
      o_next.pos[c] = pos;

      if (st.pend.turn_pass && st.pend.turn == 3'(c) && deficit > 0 && offer_words[c] == 6'd0)
        deficit = '0;
      if (st.pend.turn_pass && st.pend.turn + 3'd1 == 3'(c))
        deficit = deficit + (DEFICIT_W + 1)'({weight(i_weights, 3'(c)), QUANTUM_SHIFT'(0)});
      if (deficit < (DEFICIT_W + 1)'(DEFICIT_FLOOR)) deficit = (DEFICIT_W + 1)'(DEFICIT_FLOOR);
      o_next.deficit[c] = DEFICIT_W'(deficit);
    end
  end

endmodule
