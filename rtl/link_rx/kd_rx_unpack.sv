// In-order receive beat handling: segment walk, fragments and line alignment per class.
module kd_rx_unpack
  import kd_pkg::*;
#(
    localparam int unsigned RX_SLOTS = 1 << RX_SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // corrected beats in flit order
    input logic                      i_beat_valid,
    input kd_beat_t                  i_beat,
    input logic     [BEAT_IDX_W-1:0] i_beat_idx,
    input logic     [ RX_SLOT_W-1:0] i_beat_slot,
    input logic                      i_beat_last,   // beat 0 alone for an idle flit

    // per-slot results from the join
    input logic    [RX_SLOTS-1:0]      i_slot_known,
    input kd_fec_e [RX_SLOTS-1:0]      i_slot_fec,
    input logic    [RX_SLOTS-1:0][7:0] i_slot_flit_num,

    // per-slot flit decisions, and the slot whose last beat has passed
    input  logic [ RX_SLOTS-1:0] i_slot_decided,
    input  logic [ RX_SLOTS-1:0] i_slot_deliver,
    input  logic [ RX_SLOTS-1:0] i_slot_control,
    // verilator lint_off UNUSEDSIGNAL
    // The pass bit feeds the assertions only
    input  logic [ RX_SLOTS-1:0] i_slot_pass,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 o_slot_release,
    output logic [RX_SLOT_W-1:0] o_slot_release_id,

    // receive mode switch
    output logic           o_rx_sw_valid,
    output kd_mode_t       o_rx_sw_mode,
    output logic     [7:0] o_rx_sw_flit_num,

    // line plans of the class buffers, and the fragment data rotated to its line position
    output kd_line_plan_t [   NUM_CLASSES-1:0] o_plan,
    output kd_beat_t      [FRAGS_PER_BEAT-1:0] o_frag_data
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam int unsigned POS_W = 7;  // word position relative to the beat
  localparam logic [POS_W-1:0] POS_MAX = '1;
  localparam logic [POS_W-1:0] BEAT_END = POS_W'(BEAT_WORDS);
  localparam int unsigned CANDIDATES = MAX_HDRS_PER_BEAT + 1;

  typedef logic [RX_SLOT_W-1:0] slot_t;
  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [1:0] {
    SEG_PAD  = 2'd0,
    SEG_CTRL = 2'd1,
    SEG_BULK = 2'd2
  } seg_e;

  // One beat word read as a segment header
  typedef struct packed {
    seg_e       kind;
    kd_class_e  cls;
    logic       som;
    logic       eom;
    logic [1:0] last_bytes;
  } seg_info_t;

  function automatic kd_word_t beat_word(kd_beat_t beat, logic [3:0] w);
    return beat[32*w+:32];
  endfunction

  // STAGE B: HEADER DECODE AND SEGMENT WALK
  // The cursor is the next header position relative to the beat. It is the only state carried
  // from beat to beat, so the walk is three table lookups on the decoded words.
  seg_info_t word_info[BEAT_WORDS];
  pos_t word_next[BEAT_WORDS];
  logic beat_hdr_ll;
  pos_t limit;
  pos_t cursor_r;
  pos_t cursor_nxt;
  seg_info_t open_r;
  seg_info_t open_nxt;
  pos_t walk_pos[CANDIDATES];
  logic [MAX_HDRS_PER_BEAT-1:0] walk_hdr;
  seg_info_t walk_info[MAX_HDRS_PER_BEAT];
  logic walk_extra;

  logic b_valid_r;
  logic b_last_r;
  logic [BEAT_IDX_W-1:0] b_idx_r;
  slot_t b_slot_r;
  kd_beat_t b_beat_r;
  pos_t b_limit_r;
  pos_t b_pos_r[CANDIDATES];
  logic [MAX_HDRS_PER_BEAT-1:0] b_hdr_r;
  seg_info_t b_info_r[MAX_HDRS_PER_BEAT];
  seg_info_t b_open_r;
  logic b_extra_r;

  always_comb begin
    for (int w = 0; w < BEAT_WORDS; w++) begin
      // verilator lint_off UNUSEDSIGNAL
      // Reserved header bits are not checked
      kd_seg_hdr_t seg;
      // verilator lint_on UNUSEDSIGNAL
      logic [8:0] span;
      logic [8:0] next;
      seg = kd_seg_hdr_t'(beat_word(i_beat, 4'(w)));
      word_info[w].cls = kd_class_e'(seg.kind[2:0]);
      word_info[w].som = seg.som;
      word_info[w].eom = seg.eom;
      word_info[w].last_bytes = seg.length[1:0] - 2'd1;
      if (seg.kind[3]) begin
        word_info[w].kind = SEG_BULK;
        span = (9'(seg.length) + 9'd3) >> 2;
      end else if (seg.kind == SK_CONTROL) begin
        word_info[w].kind = SEG_CTRL;
        span = (9'(seg.length) + 9'd3) >> 2;
      end else begin
        // Null and unknown kinds pad by word count
        word_info[w].kind = SEG_PAD;
        span = 9'(seg.length);
      end
      next = 9'(w) + 9'd1 + span;
      word_next[w] = (next > 9'(POS_MAX)) ? POS_MAX : pos_t'(next);
    end
  end

  assign beat_hdr_ll = i_beat[2];

  // Header positions stop at the bulk end word in the last beat. The last beat comes at least
  // three cycles after the flit's status, so the slot's mode is known.
  always_comb begin
    if (i_beat_idx == LAST_BEAT)
      limit = pos_t'(bulk_end_word(i_slot_fec[i_beat_slot])) - pos_t'(47);
    else limit = BEAT_END;
  end

  always_comb begin
    logic more;
    more = 1'b1;
    if (i_beat_idx == '0) walk_pos[0] = beat_hdr_ll ? BEAT_END : pos_t'(1);
    else walk_pos[0] = cursor_r;
    for (int k = 0; k < MAX_HDRS_PER_BEAT; k++) begin
      more = more && (walk_pos[k] < limit);
      walk_hdr[k] = more;
      walk_info[k] = word_info[walk_pos[k][3:0]];
      walk_pos[k+1] = more ? word_next[walk_pos[k][3:0]] : walk_pos[k];
    end
  end

  assign walk_extra = walk_hdr[MAX_HDRS_PER_BEAT-1] && (walk_pos[MAX_HDRS_PER_BEAT] < limit);

  always_comb begin
    cursor_nxt = (walk_pos[MAX_HDRS_PER_BEAT] >= BEAT_END) ?
        walk_pos[MAX_HDRS_PER_BEAT] - BEAT_END : '0;
    open_nxt = (i_beat_idx == '0) ? '0 : open_r;
    if (walk_pos[0] > '0) open_nxt.som = 1'b0;
    for (int k = 0; k < MAX_HDRS_PER_BEAT; k++) begin
      if (walk_hdr[k]) begin
        open_nxt = walk_info[k];
        // SOM stays pending while the data starts in the next beat
        open_nxt.som = walk_info[k].som && (walk_pos[k] == BEAT_END - 1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      cursor_r  <= '0;
      open_r    <= '0;
    end else begin
      b_valid_r <= i_beat_valid;
      if (i_beat_valid) begin
        cursor_r <= cursor_nxt;
        open_r   <= open_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      b_idx_r   <= i_beat_idx;
      b_last_r  <= i_beat_last;
      b_slot_r  <= i_beat_slot;
      b_beat_r  <= i_beat;
      b_limit_r <= limit;
      b_pos_r   <= walk_pos;
      b_hdr_r   <= walk_hdr;
      b_info_r  <= walk_info;
      b_open_r  <= (i_beat_idx == '0) ? '0 : open_r;
      b_extra_r <= walk_extra;
    end
  end

  // STAGE C: FRAGMENTS
  kd_frag_t cand[CANDIDATES];
  kd_frag_t frag_nxt[FRAGS_PER_BEAT];
  logic [2:0] cand_count;
  logic ctrl_found;
  kd_word_t ctrl_word;

  logic c_valid_r;
  logic c_last_r;
  logic [BEAT_IDX_W-1:0] c_idx_r;
  slot_t c_slot_r;
  kd_beat_t c_beat_r;
  kd_frag_t c_frag_r[FRAGS_PER_BEAT];
  logic c_ctrl_r;
  kd_word_t c_ctrl_word_r;
  logic c_extra_r;
  logic c_frag_over_r;

  function automatic pos_t pos_min(pos_t a, pos_t b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    pos_t cont_end;
    cont_end = pos_min(b_pos_r[0], b_limit_r);
    cand[0] = '0;
    cand[0].valid = (b_open_r.kind == SEG_BULK) && (cont_end > '0);
    cand[0].cls = b_open_r.cls;
    cand[0].first = '0;
    cand[0].words = 5'(cont_end);
    cand[0].som = b_open_r.som;
    cand[0].eom = b_open_r.eom && (b_pos_r[0] <= BEAT_END);
    cand[0].last_bytes = b_open_r.last_bytes;
    for (int k = 0; k < MAX_HDRS_PER_BEAT; k++) begin
      pos_t data_start;
      pos_t data_end;
      data_start = b_pos_r[k] + 1'b1;
      data_end = pos_min(b_pos_r[k+1], b_limit_r);
      cand[k+1] = '0;
      cand[k+1].valid = b_hdr_r[k] && (b_info_r[k].kind == SEG_BULK) && (data_start < data_end);
      cand[k+1].cls = b_info_r[k].cls;
      cand[k+1].first = data_start[3:0];
      cand[k+1].words = 5'(data_end - data_start);
      cand[k+1].som = b_info_r[k].som;
      cand[k+1].eom = b_info_r[k].eom && (b_pos_r[k+1] <= BEAT_END);
      cand[k+1].last_bytes = b_info_r[k].last_bytes;
    end
  end

  // Pack the bulk candidates into the fragment slots in word order
  always_comb begin
    cand_count = '0;
    for (int j = 0; j < FRAGS_PER_BEAT; j++) frag_nxt[j] = '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      if (cand[k].valid) begin
        for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
          if (cand_count == 3'(j)) frag_nxt[j] = cand[k];
        end
        cand_count = cand_count + 1'b1;
      end
    end
  end

  // Control segment data word
  always_comb begin
    ctrl_found = 1'b0;
    ctrl_word  = beat_word(b_beat_r, '0);
    for (int k = MAX_HDRS_PER_BEAT - 1; k >= 0; k--) begin
      if (b_hdr_r[k] && (b_info_r[k].kind == SEG_CTRL) && (b_pos_r[k] < BEAT_END - 1'b1)) begin
        ctrl_found = 1'b1;
        ctrl_word  = beat_word(b_beat_r, b_pos_r[k][3:0] + 1'b1);
      end
    end
    if ((b_open_r.kind == SEG_CTRL) && (b_pos_r[0] > '0)) begin
      ctrl_found = 1'b1;
      ctrl_word  = beat_word(b_beat_r, '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c_valid_r <= 1'b0;
    else c_valid_r <= b_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_idx_r       <= b_idx_r;
      c_last_r      <= b_last_r;
      c_slot_r      <= b_slot_r;
      c_beat_r      <= b_beat_r;
      c_frag_r      <= frag_nxt;
      c_ctrl_r      <= ctrl_found;
      c_ctrl_word_r <= ctrl_word;
      c_extra_r     <= b_extra_r;
      c_frag_over_r <= (cand_count > 3'(FRAGS_PER_BEAT));
    end
  end

  // STAGE D: FLIT DECISION
  // The decision of a flit is read two cycles after each of its beats left the decoder. The
  // decoder holds the beats of a flit whose CRC term takes two passes, so the term, and with it
  // the in-order decision, is in by then.
  // verilator lint_off UNUSEDSIGNAL
  // The mode switch needs only the mode and the slot count
  kd_ctrl_word_t c_ctrl;
  // verilator lint_on UNUSEDSIGNAL
  logic flit_deliver;
  logic flit_control;

  assign c_ctrl = kd_ctrl_word_t'(c_ctrl_word_r);
  assign flit_deliver = i_slot_deliver[c_slot_r];
  assign flit_control = i_slot_control[c_slot_r];

  // SLOT RELEASE
  // A flit sent as beat 0 alone is released three cycles after that beat, where its beat 3 would
  // have been. The decision of a flit can be taken in the cycle its beat 0 reaches this stage, and
  // the decision and the release of one slot must not meet.
  localparam int unsigned SHORT_DELAY = FLIT_BEATS - 1;

  logic [SHORT_DELAY-1:0] short_valid_r;
  slot_t [SHORT_DELAY-1:0] short_slot_r;
  logic full_release;

  assign full_release = c_valid_r && c_last_r && (c_idx_r == LAST_BEAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_valid_r <= '0;
    end else begin
      short_valid_r <= {
        short_valid_r[SHORT_DELAY-2:0], c_valid_r && c_last_r && (c_idx_r != LAST_BEAT)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    short_slot_r <= {short_slot_r[SHORT_DELAY-2:0], c_slot_r};
  end

  assign o_slot_release = full_release || short_valid_r[SHORT_DELAY-1];
  assign o_slot_release_id = short_valid_r[SHORT_DELAY-1] ? short_slot_r[SHORT_DELAY-1] : c_slot_r;

  // MODE SWITCH OUTPUT
  logic rx_sw_valid_r;
  kd_mode_t rx_sw_mode_r;
  logic [7:0] rx_sw_flit_num_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rx_sw_valid_r <= 1'b0;
    else rx_sw_valid_r <= c_valid_r && c_ctrl_r && flit_control;
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && c_ctrl_r) begin
      rx_sw_mode_r     <= c_ctrl.mode;
      rx_sw_flit_num_r <= i_slot_flit_num[c_slot_r] + c_ctrl.slots_left;
    end
  end

  assign o_rx_sw_valid    = rx_sw_valid_r;
  assign o_rx_sw_mode     = rx_sw_mode_r;
  assign o_rx_sw_flit_num = rx_sw_flit_num_r;

  // LINE PLAN AND ALIGNMENT
  logic [FRAGS_PER_BEAT-1:0][3:0] frag_off;
  kd_beat_t [FRAGS_PER_BEAT-1:0] frag_aligned;
  kd_frag_t [FRAGS_PER_BEAT-1:0] frag_in;
  kd_frag_t [FRAGS_PER_BEAT-1:0] frag_out;
  logic beat_deliver;

  assign beat_deliver = c_valid_r && flit_deliver;

  always_comb begin
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      frag_in[j] = c_frag_r[j];
      frag_out[j] = c_frag_r[j];
      frag_out[j].valid = beat_deliver && c_frag_r[j].valid;
    end
  end

  kd_rx_line_plan u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_frag       (frag_in),
      .i_deliver    (beat_deliver),
      .o_frag_offset(frag_off),
      .o_plan       (o_plan)
  );

  always_comb begin
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      logic [3:0] shift;
      shift = c_frag_r[j].first - frag_off[j];
      for (int w = 0; w < BEAT_WORDS; w++) begin
        frag_aligned[j][32*w+:32] = beat_word(c_beat_r, 4'(w) + shift);
      end
    end
  end

  // The plan register of the same beat sits in u_plan
  kd_beat_t [FRAGS_PER_BEAT-1:0] frag_data_r;

  always_ff @(posedge i_clk) begin
    if (c_valid_r) frag_data_r <= frag_aligned;
  end

  assign o_frag_data = frag_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Beats follow their status, and the flit is decided by stage D
  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> i_slot_known[b_slot_r]);
  a_decision_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> i_slot_decided[c_slot_r]);
  // Beats of a flit arrive in order
  logic [BEAT_IDX_W-1:0] beat_expect_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_expect_r <= '0;
    else if (i_beat_valid) beat_expect_r <= i_beat_last ? '0 : i_beat_idx + 1'b1;
  end
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (i_beat_idx == beat_expect_r));
  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && (i_beat_idx == LAST_BEAT) |-> i_beat_last);
  // A flit cut short carries neither fragments nor a mode switch
  a_short_not_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r && c_last_r && (c_idx_r != LAST_BEAT) |-> !flit_deliver && !flit_control);
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(full_release && short_valid_r[SHORT_DELAY-1]));
  // At most three segment headers in one beat of a good flit
  a_header_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c_valid_r && i_slot_pass[c_slot_r]) |-> !c_extra_r);
  // At most three data fragments per beat
  a_fragment_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c_valid_r && i_slot_pass[c_slot_r]) |-> !c_frag_over_r);
  // Per class a message starts only when none is open, and continues only when one is
  logic [NUM_CLASSES-1:0] msg_open_r;
  logic [NUM_CLASSES-1:0] msg_open_nxt;
  logic frag_som_ok;
  always_comb begin
    msg_open_nxt = msg_open_r;
    frag_som_ok  = 1'b1;
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      if (frag_out[j].valid) begin
        if (c_frag_r[j].som == msg_open_nxt[c_frag_r[j].cls]) frag_som_ok = 1'b0;
        msg_open_nxt[c_frag_r[j].cls] = !c_frag_r[j].eom;
      end
    end
    if (i_init) msg_open_nxt = '0;
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) msg_open_r <= '0;
    else msg_open_r <= msg_open_nxt;
  end
  a_som_on_fresh_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frag_som_ok);
`endif

endmodule
