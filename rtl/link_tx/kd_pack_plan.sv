// Bulk segment planner: per-class offers, credit and line accounting, weighted round robin, one beat per call.
module kd_pack_plan
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // class queue descriptors
    output logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] o_plan_msg,
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc0,
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc1,

    // peer credit
    input logic                i_peer_credit_valid,
    input logic [         2:0] i_peer_credit_class,
    input logic [CREDIT_W-1:0] i_peer_credit_count,

    input logic [31:0] i_wrr_weights,

    // beat request
    input  logic                  i_go,
    input  logic [BEAT_IDX_W-1:0] i_beat,
    input  logic                  i_beat0_ll,    // LL rides beat 0 of this flit
    input  logic                  i_payload_ok,  // with beat 0: bulk may start a payload flit
    input  logic [WORD_IDX_W-1:0] i_pack_end,    // last bulk word of this flit
    output logic                  o_payload,     // with beat 0: the flit carries bulk

    // plan of the beat requested in the previous cycle
    output kd_plan_beat_t                        o_plan,
    output logic          [NUM_CLASSES-1:0][4:0] o_take
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned TOUCH_CYCLES = 2;  // cycles until a placement shows in the offers
  localparam int unsigned DEFICIT_W = 12;
  localparam int unsigned QUANTUM_SHIFT = 6;  // 64 words per unit of weight
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = -1024;

  typedef logic [WORD_IDX_W:0] pos_t;  // flit word index with room for one overflow bit

  // CLASS STATE
  // Updated one cycle after the beat that placed the words, from the registered plan.
  logic [NC-1:0][MSG_PTR_W-1:0] msg_r;  // message being planned
  logic [NC-1:0][7:0] done_words_r;  // words of it already planned, mod 256
  logic [NC-1:0][2:0] lines_r;  // receive lines completed in this flit
  logic [NC-1:0][CREDIT_W-1:0] sent_r;  // lines started, mod 256
  logic [NC-1:0][CREDIT_W-1:0] freed_r;  // peer's freed lines, mod 256
  logic [NC-1:0][DEFICIT_W-1:0] deficit_r;

  assign o_plan_msg = msg_r;

  // OFFER STAGE
  logic [NC-1:0][5:0] offer_words_r;
  logic [NC-1:0] offer_eom_r;
  logic [NC-1:0] offer_som_r;
  logic [NC-1:0][1:0] offer_bytes_r;
  logic [NC-1:0][5:0] next_words_r;  // next message, valid when the offer ends this one
  logic [NC-1:0] next_eom_r;
  logic [NC-1:0][1:0] next_bytes_r;
  logic fresh_flit;

  // Largest segment that the queue, credit and line limits allow
  function automatic logic [5:0] seg_limit(input logic [7:0] queued, input logic msg_done,
                                           input logic [3:0] offset, input logic [7:0] credit_lines,
                                           input logic [2:0] budget, output logic eom);
    logic [6:0] credit_words;
    logic [6:0] cap;
    logic [6:0] line_cap;
    logic [7:0] eom_cap;
    logic [5:0] words;
    if (credit_lines >= 8'd4) credit_words = 7'd63;
    else
      credit_words = 7'({credit_lines[1:0], 4'd0}) + ((offset != 4'd0) ? 7'(5'd16 - 5'(offset)) : 7'd0);
    line_cap = 7'({budget, 4'd0}) + 7'd15 - 7'(offset);
    eom_cap = 8'({budget, 4'd0}) - 8'(offset);
    cap = 7'(MAX_SEG_WORDS);
    if (credit_words < cap) cap = credit_words;
    if (line_cap < cap) cap = line_cap;
    eom = 1'b0;
    if (msg_done && queued <= 8'(cap) && queued != 8'd0) begin
      if (!eom_cap[7] && queued <= eom_cap) begin
        words = 6'(queued);
        eom   = 1'b1;
      end else begin
        words = 6'(queued) - 6'd1;
      end
    end else if (queued < 8'(cap)) begin
      words = 6'(queued);
    end else begin
      words = 6'(cap);
    end
    return words;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_words_r <= '0;
      offer_eom_r   <= '0;
      offer_som_r   <= '0;
      offer_bytes_r <= '0;
      next_words_r  <= '0;
      next_eom_r    <= '0;
      next_bytes_r  <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        logic [7:0] queued;
        logic [3:0] offset;
        logic [7:0] credit_lines;
        logic [2:0] budget;
        logic [5:0] words;
        logic eom;
        logic [3:0] span_lines;
        logic [7:0] new_lines;
        logic [7:0] next_credit;
        logic [2:0] next_budget;
        logic [5:0] next_words;
        logic next_eom;
        queued = i_desc0[c].exists ? i_desc0[c].words - done_words_r[c] : 8'd0;
        offset = done_words_r[c][3:0];
        credit_lines = class_buf_lines(kd_class_e'(c)) - (sent_r[c] - freed_r[c]);
        budget = fresh_flit ? 3'd4 : 3'd4 - lines_r[c];
        words = seg_limit(queued, i_desc0[c].done, offset, credit_lines, budget, eom);
        offer_words_r[c] <= words;
        offer_eom_r[c]   <= eom;
        offer_som_r[c]   <= (done_words_r[c] == 8'd0);
        offer_bytes_r[c] <= i_desc0[c].bytes;

        // state after this offer is placed whole with its end of message
        span_lines = 4'((8'(offset) + queued + 8'd15) >> 4);
        new_lines = 8'(span_lines) - ((offset != 4'd0) ? 8'd1 : 8'd0);
        next_credit = credit_lines - new_lines;
        next_budget = budget - 3'(span_lines);
        next_words = seg_limit(
          i_desc1[c].exists ? i_desc1[c].words : 8'd0,
          i_desc1[c].done,
          4'd0,
          next_credit,
          next_budget,
          next_eom
        );
        next_words_r[c] <= eom ? next_words : 6'd0;
        next_eom_r[c]   <= eom && next_eom;
        next_bytes_r[c] <= i_desc1[c].bytes;
      end
    end
  end

  // EFFECTIVE OFFERS
  // A class placed in the last two cycles is not yet in the offer stage; it uses what the
  // placement left of its offer instead (nothing where that is not known in time).
  logic [NC-1:0][1:0] age_r;
  logic [NC-1:0][5:0] cand_words_r;
  logic [NC-1:0] cand_eom_r;
  logic [NC-1:0] cand_som_r;
  logic [NC-1:0][1:0] cand_bytes_r;

  logic [NC-1:0][5:0] eff_words;
  logic [NC-1:0] eff_eom;
  logic [NC-1:0] eff_som;
  logic [NC-1:0][1:0] eff_bytes;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      if (age_r[c] != 2'd0) begin
        eff_words[c] = cand_words_r[c];
        eff_eom[c]   = cand_eom_r[c];
        eff_som[c]   = cand_som_r[c];
        eff_bytes[c] = cand_bytes_r[c];
      end else begin
        eff_words[c] = offer_words_r[c];
        eff_eom[c]   = offer_eom_r[c];
        eff_som[c]   = offer_som_r[c];
        eff_bytes[c] = offer_bytes_r[c];
      end
    end
  end

  // BEAT GEOMETRY
  logic flit_active_r;
  logic cont_valid_r;
  pos_t cont_end_r;  // last word of the segment that runs into later beats
  logic [2:0] cont_cls_r;
  logic [WORD_IDX_W-1:0] pack_end_r;
  logic [WORD_IDX_W-1:0] pack_end;
  pos_t first;
  pos_t last;
  logic beat_bulk;
  logic cont_full;
  logic cont_here;
  pos_t p1;
  logic [4:0] cont_take;
  pos_t to_last;  // data words after a header at p1 up to the beat end
  pos_t room1;  // data words after a header at p1 up to the flit end
  logic open1;

  assign pack_end = (i_beat == 2'd0) ? i_pack_end : pack_end_r;
  assign first = (i_beat == 2'd0) ? pos_t'(1) : pos_t'({i_beat, 4'd0});
  assign last = (i_beat == 2'd3) ? pos_t'(pack_end) : pos_t'({i_beat, 4'hF});

  always_comb begin
    if (i_beat == 2'd0) o_payload = i_payload_ok && (|eff_words);
    else o_payload = flit_active_r;
  end

  assign beat_bulk = o_payload && !(i_beat == 2'd0 && i_beat0_ll);
  assign cont_full = cont_valid_r && (cont_end_r >= last);
  assign cont_here = cont_valid_r && (cont_end_r[5:4] == i_beat) && !cont_full;
  assign p1 = cont_full ? last + pos_t'(1) : (cont_here ? cont_end_r + pos_t'(1) : first);
  assign cont_take = cont_full ? 5'(last - first) + 5'd1 : (cont_here ? 5'(cont_end_r - first) + 5'd1 : 5'd0);
  assign to_last = last - p1;
  assign room1 = pos_t'(pack_end) - p1;
  assign open1 = beat_bulk && !cont_full;

  // PER-CLASS FIRST SEGMENT
  // Every quantity a class would have as the first segment is formed for all classes at once,
  // and the pick only selects, to keep the beat loop short.
  pos_t [NC-1:0] sum1;
  logic [NC-1:0] capped1;
  logic [NC-1:0][5:0] len1_c;
  pos_t [NC-1:0] end1_c;
  logic [NC-1:0] reach1_c;
  logic [NC-1:0][4:0] words1_c;
  logic [NC-1:0][5:0] left1_c;
  logic [NC-1:0] elig1;
  logic [NC-1:0] elig2;
  pos_t need2_max;

  assign need2_max = to_last - pos_t'(2);

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      sum1[c] = p1 + pos_t'(eff_words[c]);
      capped1[c] = sum1[c] > pos_t'(pack_end);
      len1_c[c] = capped1[c] ? 6'(room1) : eff_words[c];
      end1_c[c] = capped1[c] ? pos_t'(pack_end) : sum1[c];
      reach1_c[c] = sum1[c] >= last;
      words1_c[c] = reach1_c[c] ? 5'(to_last) : 5'(eff_words[c]);
      left1_c[c] = capped1[c] ? 6'(sum1[c] - pos_t'(pack_end)) : 6'd0;
      elig1[c] = (eff_words[c] != 6'd0) && (room1 != '0);
      // the second segment fills the beat exactly and never ends its message there
      elig2[c] = (eff_words[c] != 6'd0) && (pos_t'(eff_words[c]) > need2_max);
    end
  end

  // ROUND ROBIN PICKS
  // Deficit round robin in words: the turn holder gets the first segment of each flit until its
  // deficit is spent, and every class is charged for all words it places.
  logic [2:0] turn_r;
  logic [2:0] rotate_r;
  logic first_open_r;  // the first segment of this flit is still to be placed
  logic first_open;
  logic [2:0] start1;

  function automatic logic [3:0] weight(input logic [31:0] weights, input logic [2:0] cls);
    logic [3:0] w;
    w = weights[4*cls+:4];
    return (w == 4'd0) ? 4'd1 : w;
  endfunction

  // First requester at or after start, in rotation
  function automatic logic [3:0] pick(input logic [NC-1:0] req, input logic [2:0] start);
    logic [2*NC-1:0] doubled;
    logic [3:0] result;
    doubled = {req, req} >> start;
    result  = 4'b1000;
    for (int i = NC - 1; i >= 0; i--) begin
      if (doubled[i]) result = {1'b0, 3'(32'(start) + i)};
    end
    return result;
  endfunction

  assign first_open = (i_beat == 2'd0) ? 1'b1 : first_open_r;
  assign start1 = first_open ? turn_r : rotate_r;

  logic [3:0] pick1;
  logic [3:0] pick2;
  logic have1;
  logic [2:0] cls1;
  logic [NC-1:0] not1;
  logic [5:0] len1;
  pos_t end1;
  logic reach1;
  logic eom1;
  logic [4:0] words1;
  logic open2;
  logic have2;
  logic [2:0] cls2;
  pos_t p2;
  logic [4:0] words2;

  assign pick1 = pick(elig1, start1);
  assign have1 = open1 && !pick1[3];
  assign cls1  = pick1[2:0];
  always_comb begin
    for (int c = 0; c < NC; c++) not1[c] = (3'(c) != cls1);
  end
  // classes before the first pick in rotation are not eligible at all, so one start serves both
  assign pick2 = pick(elig2 & not1, start1);

  assign len1 = len1_c[cls1];
  assign end1 = end1_c[cls1];
  assign reach1 = reach1_c[cls1];
  assign eom1 = eff_eom[cls1] && !capped1[cls1];
  assign words1 = words1_c[cls1];

  assign p2 = end1 + pos_t'(1);
  assign words2 = 5'(last - p2);
  assign open2 = have1 && !reach1;
  assign have2 = open2 && !pick2[3] && (words2 != 5'd0);
  assign cls2 = pick2[2:0];

  // PLAN REGISTER
  typedef struct packed {
    logic       valid;
    logic [1:0] beat;
    logic [3:0] first;
    logic [4:0] cont_words;
    logic [2:0] cont_cls;
    logic       seg1_valid;
    logic       seg1_bulk;
    logic [2:0] seg1_cls;
    logic [3:0] seg1_pos;
    logic [5:0] seg1_len;    // bulk: data words; null: words that follow
    logic [4:0] seg1_words;  // data words within this beat
    logic       seg1_som;
    logic       seg1_eom;
    logic [1:0] seg1_bytes;
    logic       seg2_valid;
    logic       seg2_bulk;
    logic [2:0] seg2_cls;
    logic [3:0] seg2_pos;
    logic [4:0] seg2_words;
    logic       seg2_som;
  } raw_plan_t;

  raw_plan_t raw;
  raw_plan_t raw_r;

  always_comb begin
    raw = '0;
    raw.valid = i_go && beat_bulk;
    raw.beat = i_beat;
    raw.first = first[3:0];
    raw.cont_words = (i_go && beat_bulk) ? cont_take : 5'd0;
    raw.cont_cls = cont_cls_r;
    raw.seg1_valid = i_go && open1;
    raw.seg1_bulk = have1;
    raw.seg1_cls = cls1;
    raw.seg1_pos = p1[3:0];
    raw.seg1_len = have1 ? len1 : 6'(to_last);
    raw.seg1_words = have1 ? words1 : 5'(to_last);
    raw.seg1_som = eff_som[cls1];
    raw.seg1_eom = eom1;
    raw.seg1_bytes = eff_bytes[cls1];
    raw.seg2_valid = i_go && open2;
    raw.seg2_bulk = have2;
    raw.seg2_cls = cls2;
    raw.seg2_pos = p2[3:0];
    raw.seg2_words = words2;
    raw.seg2_som = eff_som[cls2];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) raw_r <= '0;
    else raw_r <= raw;
  end

  // PLAN OUT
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

  always_comb begin
    o_plan = '0;
    o_plan.valid = raw_r.valid;
    o_plan.beat = raw_r.beat;
    o_plan.first = raw_r.first;
    o_plan.cont_words = raw_r.cont_words;
    o_plan.cont_cls = raw_r.cont_cls;

    o_plan.seg1.valid = raw_r.seg1_valid;
    o_plan.seg1.is_null = !raw_r.seg1_bulk;
    o_plan.seg1.cls = raw_r.seg1_cls;
    o_plan.seg1.pos = raw_r.seg1_pos;
    o_plan.seg1.words = raw_r.seg1_words;
    o_plan.seg1.base = (raw_r.seg1_cls == raw_r.cont_cls) ? raw_r.cont_words : 5'd0;
    o_plan.seg1.hdr = raw_r.seg1_bulk ?
        bulk_hdr(raw_r.seg1_cls, raw_r.seg1_som, raw_r.seg1_eom, raw_r.seg1_len, raw_r.seg1_bytes) :
        null_hdr(raw_r.seg1_len);

    o_plan.seg2.valid = raw_r.seg2_valid;
    o_plan.seg2.is_null = !raw_r.seg2_bulk;
    o_plan.seg2.cls = raw_r.seg2_cls;
    o_plan.seg2.pos = raw_r.seg2_pos;
    o_plan.seg2.words = raw_r.seg2_words;
    o_plan.seg2.base = (raw_r.seg2_cls == raw_r.cont_cls) ? raw_r.cont_words : 5'd0;
    o_plan.seg2.hdr = raw_r.seg2_bulk ?
        bulk_hdr(raw_r.seg2_cls, raw_r.seg2_som, 1'b0, 6'(raw_r.seg2_words), 2'd0) :
        null_hdr(6'(raw_r.seg2_words));

    for (int c = 0; c < NC; c++) begin
      o_take[c] = '0;
      if (raw_r.cont_cls == 3'(c)) o_take[c] = o_take[c] + raw_r.cont_words;
      if (raw_r.seg1_valid && raw_r.seg1_bulk && raw_r.seg1_cls == 3'(c))
        o_take[c] = o_take[c] + raw_r.seg1_words;
      if (raw_r.seg2_valid && raw_r.seg2_bulk && raw_r.seg2_cls == 3'(c))
        o_take[c] = o_take[c] + raw_r.seg2_words;
    end
  end

  // BEAT LOOP STATE
  logic turn_pass;
  logic turn_idle;
  logic [2:0] turn_next_class;

  assign turn_next_class = turn_r + 3'd1;
  assign turn_idle = (eff_words[turn_r] == 6'd0);
  assign turn_pass = i_go && (i_beat == 2'd0) && o_payload && (turn_idle || $signed(
      deficit_r[turn_r]
  ) <= 0);

  logic last_beat;
  assign last_beat = i_go && (i_beat == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flit_active_r <= 1'b0;
      cont_valid_r <= 1'b0;
      cont_end_r <= '0;
      cont_cls_r <= '0;
      pack_end_r <= '0;
      turn_r <= '0;
      rotate_r <= '0;
      first_open_r <= 1'b0;
      age_r <= '0;
      cand_words_r <= '0;
      cand_eom_r <= '0;
      cand_som_r <= '0;
      cand_bytes_r <= '0;
    end else begin
      for (int c = 0; c < NC; c++) if (age_r[c] != 2'd0) age_r[c] <= age_r[c] - 2'd1;
      if (i_go) begin
        if (i_beat == 2'd0) begin
          flit_active_r <= o_payload;
          pack_end_r <= i_pack_end;
        end
        if (last_beat) flit_active_r <= 1'b0;
        if (turn_pass) turn_r <= turn_next_class;
        first_open_r <= first_open && !have1 && !last_beat;
        if (have2) rotate_r <= cls2 + 3'd1;
        else if (have1) rotate_r <= cls1 + 3'd1;

        // continuation into the next beat
        if (open1) begin
          cont_valid_r <= have1 && reach1 && (end1 > last);
          cont_end_r   <= end1;
          cont_cls_r   <= cls1;
        end else if (!beat_bulk) begin
          cont_valid_r <= 1'b0;
        end
        if (last_beat) cont_valid_r <= 1'b0;

        // what the placement left of each placed class's offer
        if (have1) begin
          age_r[cls1] <= 2'(TOUCH_CYCLES);
          if (eom1) begin
            cand_words_r[cls1] <= (age_r[cls1] == 2'd0) ? next_words_r[cls1] : 6'd0;
            cand_eom_r[cls1]   <= next_eom_r[cls1];
            cand_som_r[cls1]   <= 1'b1;
            cand_bytes_r[cls1] <= next_bytes_r[cls1];
          end else begin
            cand_words_r[cls1] <= left1_c[cls1];
            cand_eom_r[cls1]   <= eff_eom[cls1];
            cand_som_r[cls1]   <= 1'b0;
            cand_bytes_r[cls1] <= eff_bytes[cls1];
          end
        end
        // the second segment leaves the rest of its offer to the offer stage
        if (have2) begin
          age_r[cls2] <= 2'(TOUCH_CYCLES);
          cand_words_r[cls2] <= 6'd0;
        end
      end
    end
  end

  // DELAYED CLASS STATE UPDATE
  logic upd_last_r;
  logic upd_turn_pass_r;
  logic [2:0] upd_turn_r;
  logic [5:0] upd_len1_r;
  logic upd_eom1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_last_r <= 1'b0;
      upd_turn_pass_r <= 1'b0;
      upd_turn_r <= '0;
      upd_len1_r <= '0;
      upd_eom1_r <= 1'b0;
    end else begin
      upd_last_r <= last_beat;
      upd_turn_pass_r <= turn_pass;
      upd_turn_r <= turn_r;
      upd_len1_r <= len1;
      upd_eom1_r <= eom1;
    end
  end

  assign fresh_flit = last_beat || upd_last_r;

  task automatic place(input logic [3:0] offset, input logic [5:0] words, input logic eom,
                       output logic [2:0] completed, output logic [7:0] started);
    logic [6:0] stop;
    logic [2:0] stop_lines;
    stop = 7'(offset) + 7'(words);
    stop_lines = 3'((stop + 7'd15) >> 4);
    completed = 3'(stop[6:4]) + ((eom && stop[3:0] != 4'd0) ? 3'd1 : 3'd0);
    started = 8'(stop_lines) - ((offset != 4'd0) ? 8'd1 : 8'd0);
  endtask

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_r <= '0;
      done_words_r <= '0;
      lines_r <= '0;
      sent_r <= '0;
      freed_r <= '0;
      deficit_r <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        logic hit;
        logic [5:0] words;
        logic eom;
        logic [2:0] completed;
        logic [7:0] started;
        logic signed [DEFICIT_W:0] deficit;
        hit   = 1'b0;
        words = '0;
        eom   = 1'b0;
        if (raw_r.seg1_valid && raw_r.seg1_bulk && raw_r.seg1_cls == 3'(c)) begin
          hit   = 1'b1;
          words = upd_len1_r;
          eom   = upd_eom1_r;
        end
        if (raw_r.seg2_valid && raw_r.seg2_bulk && raw_r.seg2_cls == 3'(c)) begin
          hit   = 1'b1;
          words = 6'(raw_r.seg2_words);
          eom   = 1'b0;
        end
        place(done_words_r[c][3:0], words, eom, completed, started);
        if (hit) begin
          sent_r[c] <= sent_r[c] + started;
          if (eom) begin
            msg_r[c] <= msg_r[c] + MSG_PTR_W'(1);
            done_words_r[c] <= '0;
          end else begin
            done_words_r[c] <= done_words_r[c] + 8'(words);
          end
        end
        if (upd_last_r) lines_r[c] <= '0;
        else if (hit) lines_r[c] <= lines_r[c] + completed;

        deficit = (DEFICIT_W + 1)'($signed(deficit_r[c]));
        if (upd_turn_pass_r && upd_turn_r == 3'(c) && deficit > 0 && offer_words_r[c] == 6'd0)
          deficit = '0;
        if (upd_turn_pass_r && upd_turn_r + 3'd1 == 3'(c)) begin
          deficit = deficit + (DEFICIT_W + 1)'({weight(i_wrr_weights, 3'(c)), QUANTUM_SHIFT'(0)});
        end
        if (hit) deficit = deficit - (DEFICIT_W + 1)'(words);
        if (deficit < (DEFICIT_W + 1)'(DEFICIT_FLOOR)) deficit = (DEFICIT_W + 1)'(DEFICIT_FLOOR);
        deficit_r[c] <= DEFICIT_W'(deficit);
      end
      if (i_peer_credit_valid) freed_r[i_peer_credit_class] <= i_peer_credit_count;
      if (i_init) begin
        sent_r  <= '0;
        freed_r <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic beat0_ll_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat0_ll_r <= 1'b0;
    else if (i_go && i_beat == 2'd0) beat0_ll_r <= i_beat0_ll;
  end

  for (genvar c = 0; c < NC; c++) begin : g_assert
    a_credit_never_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        8'(sent_r[c] - freed_r[c]) <= class_buf_lines(
        kd_class_e'(c)
    ));
    a_lines_per_flit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_r[c] <= 3'(MAX_LINES_PER_FLIT));
    a_take_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take[c] <= 5'd16);
  end
  a_one_header_per_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go && have1 && have2 |-> cls1 != cls2);
  a_payload_has_bulk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_go && i_beat == 2'd0 && o_payload && !i_beat0_ll |-> have1);
  a_payload_has_bulk_after_ll :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_go && i_beat == 2'd1 && flit_active_r && beat0_ll_r |-> have1);
  a_no_cont_at_flit_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go && i_beat == 2'd0 |-> !cont_valid_r);
  a_seg_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go && have1 |-> len1 != 6'd0 && end1 <= pos_t'(pack_end));
  a_second_mid_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go && have2 |-> eff_words[cls2] > 6'(words2));
`endif

endmodule
