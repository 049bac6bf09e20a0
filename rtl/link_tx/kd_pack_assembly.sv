// Beat assembly: places bulk words, headers and LL content in each beat and registers the beat out.
module kd_pack_assembly
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,
    input logic i_abort,
    input logic i_link_down,

    // beat from the slot engine
    input logic                           i_valid,
    input logic          [BEAT_IDX_W-1:0] i_beat,
    input kd_slot_flit_t                  i_flit,
    input logic                           i_plan_use,
    // verilator lint_off UNUSEDSIGNAL
    // The valid flag and the take amounts of the plan serve the slot engine only.
    input kd_plan_beat_t                  i_plan,
    // verilator lint_on UNUSEDSIGNAL

    // LL message
    input  logic                i_ll_place,  // a message, held or new, is placed
    input  logic                i_win_take,  // a message is placed in the window of beat 2
    input  logic [    LL_W-1:0] i_ll_data,
    input  logic [LL_TAG_W-1:0] i_ll_tag,
    input  logic [LL_LEN_W-1:0] i_ll_len,
    output logic                o_held,
    output logic                o_ll_drop,

    // class windows and stored beats
    input kd_beat_t [NUM_CLASSES-1:0] i_win_data,
    input kd_beat_t                   i_rp_data,

    // header
    input  logic [   ACK_W-1:0] i_local_ack,
    input  logic                i_local_ack_valid,
    input  logic                i_nak_pending,
    output logic                o_nak_sent,
    output logic                o_report,           // a header takes the credit choice
    input  logic [         2:0] i_credit_class,
    input  logic [CREDIT_W-1:0] i_credit_count,

    // beats to the encoder and the replay buffer
    output logic                       o_beat_valid,
    output kd_beat_t                   o_beat,
    output logic      [BEAT_IDX_W-1:0] o_beat_idx,
    output kd_fec_e                    o_fec,
    output kd_width_e                  o_width,
    output logic                       o_store,
    output kd_seq_t                    o_store_seq
);

  localparam logic [ACK_W-1:0] NO_ACK = '1;  // low bits of sequence 1023, the value before 0
  localparam int unsigned ROTATE_W = $clog2(BEAT_WORDS);
  localparam int unsigned DIGIT_W = 2;
  localparam int unsigned RADIX = 1 << DIGIT_W;
  localparam int unsigned ROTATE_DIGITS = ROTATE_W / DIGIT_W;
  localparam logic [WORD_IDX_W-1:0] FIRST_HALF_END = WORD_IDX_W'(SPLIT_WORD - 1);
  localparam logic [WORD_IDX_W-1:0] WIN_END = WORD_IDX_W'(SPLIT_WORD + WIN_WORDS);

  // HELD WINDOW MESSAGE
  // A message taken by the window stays in the capture registers until its beat has left the
  // packer. When an abort stops that beat, the message is offered again ahead of the holding
  // register after the retrain, with its own number, so that it is neither lost nor numbered twice.
  logic held_r;
  logic capture;

  assign capture = i_ll_place && !held_r;
  assign o_held  = held_r;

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
    else if (capture) ll_count_r <= ll_count_r + 1'b1;
  end

  // A held message is taken again from the capture registers
  always_ff @(posedge i_clk) begin
    if (capture) begin
      ll_data_r <= i_ll_data;
      ll_tag_r  <= i_ll_tag;
      ll_len_r  <= i_ll_len;
      ll_num_r  <= ll_count_r;
    end
  end

  // ASSEMBLY STAGE
  logic a_valid_r;
  logic [BEAT_IDX_W-1:0] a_beat_r;
  kd_slot_flit_t a_flit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_beat_r  <= '0;
      a_flit_r  <= '0;
    end else begin
      a_valid_r <= i_valid;
      a_beat_r  <= i_beat;
      a_flit_r  <= i_flit;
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
      if (i_plan_use) begin
        if (5'(i) >= 5'(i_plan.first) && 5'(i) < 5'(i_plan.first) + i_plan.cont_words) begin
          src_kind[i] = WS_CONT;
        end
        if (i_plan.s1_valid) begin
          if (4'(i) == i_plan.s1_pos) begin
            src_kind[i] = WS_HDR1;
          end else if (i_plan.s1_bulk && 5'(i) > 5'(i_plan.s1_pos) &&
                       5'(i) <= 5'(i_plan.s1_pos) + i_plan.s1_words) begin
            src_kind[i] = WS_DATA1;
          end
        end
        if (i_plan.s2_valid) begin
          if (4'(i) == i_plan.s2_pos) begin
            src_kind[i] = WS_HDR2;
          end else if (i_plan.s2_bulk && 5'(i) > 5'(i_plan.s2_pos) &&
                       5'(i) <= 5'(i_plan.s2_pos) + i_plan.s2_words) begin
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

  assign cont_shift = i_plan.first;
  assign seg1_shift = i_plan.s1_pos + rotate_t'(1) - rotate_t'(i_plan.s1_base);
  assign seg2_shift = i_plan.s2_pos + rotate_t'(1) - rotate_t'(i_plan.s2_base);

  always_ff @(posedge i_clk) begin
    src_kind_r    <= src_kind;
    cont_rotate_r <= rotate_select(cont_shift);
    seg1_rotate_r <= rotate_select(seg1_shift);
    seg2_rotate_r <= rotate_select(seg2_shift);
    hdr1_r        <= i_plan.s1_hdr;
    hdr2_r        <= i_plan.s2_hdr;
  end

  // Class selects of the three fragments, one copy per window word to keep each net small
  logic [BEAT_WORDS-1:0][NUM_CLASSES-1:0] cont_sel_r;
  logic [BEAT_WORDS-1:0][NUM_CLASSES-1:0] seg1_sel_r;
  logic [BEAT_WORDS-1:0][NUM_CLASSES-1:0] seg2_sel_r;

  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_sel
    (* keep *)
    always_ff @(posedge i_clk) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cont_sel_r[w][c] <= (i_plan.cont_cls == 3'(c));
        seg1_sel_r[w][c] <= (i_plan.s1_cls == 3'(c));
        seg2_sel_r[w][c] <= (i_plan.s2_cls == 3'(c));
      end
    end
  end

  logic stored_split;  // the stored flit of a replay has type 3
  logic stored_split_r;
  logic stored_win;  // its word 32 is a window header

  // Header word
  logic header_out;
  kd_hdr_t header;

  assign header_out = a_valid_r && (a_beat_r == 2'd0) && !a_flit_r.cut;
  assign o_report   = header_out;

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
    header.credit_class = i_credit_class;
    header.credit_count = i_credit_count;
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
        cont_src[w] = cont_src[w] | ({32{cont_sel_r[w][c]}} & i_win_data[c][32*w+:32]);
        seg1_src[w] = seg1_src[w] | ({32{seg1_sel_r[w][c]}} & i_win_data[c][32*w+:32]);
        seg2_src[w] = seg2_src[w] | ({32{seg2_sel_r[w][c]}} & i_win_data[c][32*w+:32]);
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
      if (i_win_take) held_r <= 1'b1;
      else if (i_ll_place || win_out) held_r <= 1'b0;
      if (i_link_down || i_init) held_r <= 1'b0;
    end
  end
  assign o_fec = o_mode_r.fec;
  assign o_width = o_mode_r.width;

  // STORE PAYLOAD FLITS
  // A payload flit cut by an abort is still stored whole, because its bulk has left the queues.
  assign o_store = o_store_r;
  assign o_store_seq = o_seq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  c_held_taken_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ll_place && held_r);
  c_held_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_link_down && held_r && !win_out);
  // a held message is taken again only once its own window beat has gone from the pipeline
  a_held_beat_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ll_place && held_r |-> !(a_valid_r && a_flit_r.win && !a_flit_r.cut) && !win_out);
  a_replay_fits_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r && a_flit_r.kind == FK_REPLAY |-> a_flit_r.rp_end <= a_flit_r.bulk_end);
  a_pack_fits_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r |-> a_flit_r.pack_end <= a_flit_r.bulk_end);
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid_r && o_mode_r.width == WIDTH_X8 |=> !o_valid_r);
  a_payload_has_bulk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r && a_flit_r.kind == FK_NEW && a_flit_r.payload && a_beat_r == (a_flit_r.ll ? 2'd1 : 2'd0)
      |-> src_kind_r[a_flit_r.ll ? 0 : 1] == WS_HDR1 && hdr1_r.kind[3]);
  // a fragment never wraps past the end of its class window, so one rotation places all of it
  a_fragment_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plan_use |-> 6'(i_plan.first) + 6'(i_plan.cont_words) <= 6'(BEAT_WORDS) &&
      (!i_plan.s1_valid || !i_plan.s1_bulk || 6'(i_plan.s1_base) + 6'(i_plan.s1_words) <= 6'(BEAT_WORDS)) &&
      (!i_plan.s2_valid || !i_plan.s2_bulk || 6'(i_plan.s2_base) + 6'(i_plan.s2_words) <= 6'(BEAT_WORDS)));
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
