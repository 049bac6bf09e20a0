// In-order receive flit handling: header actions, sequence checks and segment walk.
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

    // per-slot results from the join
    input logic    [RX_SLOTS-1:0]      i_slot_known,
    input kd_fec_e [RX_SLOTS-1:0]      i_slot_fec,
    input logic    [RX_SLOTS-1:0][7:0] i_slot_flit_num,
    input logic    [RX_SLOTS-1:0]      i_slot_done,
    input logic    [RX_SLOTS-1:0]      i_slot_pass,

    // header fields for the transmitter
    output logic                   o_peer_ack_valid,
    output logic    [   ACK_W-1:0] o_peer_ack,
    output logic                   o_peer_nak,
    output logic                   o_peer_credit_valid,
    output logic    [         2:0] o_peer_credit_class,
    output logic    [CREDIT_W-1:0] o_peer_credit_count,
    output kd_seq_t                o_local_ack,
    output logic                   o_local_ack_valid,
    output logic                   o_nak_pending,
    input  logic                   i_nak_sent,

    // sequence number that leaves the window at each delivery
    output logic             o_seq_retire_valid,
    output logic [ACK_W-1:0] o_seq_retire,

    // receive mode switch
    output logic           o_rx_sw_valid,
    output kd_mode_t       o_rx_sw_mode,
    output logic     [7:0] o_rx_sw_flit_num,

    // fragments to the class buffers, data rotated to its line position
    output kd_frag_t [FRAGS_PER_BEAT-1:0]      o_frag,
    output logic     [FRAGS_PER_BEAT-1:0][3:0] o_frag_offset,
    output kd_beat_t [FRAGS_PER_BEAT-1:0]      o_frag_data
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

  // STAGE A: PER-WORD HEADER DECODE
  seg_info_t word_info[BEAT_WORDS];
  pos_t word_next[BEAT_WORDS];

  logic a_valid_r;
  logic [BEAT_IDX_W-1:0] a_idx_r;
  slot_t a_slot_r;
  kd_beat_t a_beat_r;
  seg_info_t a_info_r[BEAT_WORDS];
  pos_t a_next_r[BEAT_WORDS];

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= i_beat_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      a_idx_r  <= i_beat_idx;
      a_slot_r <= i_beat_slot;
      a_beat_r <= i_beat;
      a_info_r <= word_info;
      a_next_r <= word_next;
    end
  end

  // STAGE B: SEGMENT WALK
  // The cursor is the next header position relative to the beat; it is the
  // only state carried from beat to beat, so the loop is three table lookups.
  logic a_hdr_ll;
  pos_t limit;
  pos_t cursor_r;
  pos_t cursor_nxt;
  seg_info_t open_r;
  seg_info_t open_nxt;
  pos_t walk_pos[CANDIDATES];
  logic [MAX_HDRS_PER_BEAT-1:0] walk_hdr;
  seg_info_t walk_info[MAX_HDRS_PER_BEAT];

  logic b_valid_r;
  logic [BEAT_IDX_W-1:0] b_idx_r;
  slot_t b_slot_r;
  kd_beat_t b_beat_r;
  pos_t b_limit_r;
  pos_t b_pos_r[CANDIDATES];
  logic [MAX_HDRS_PER_BEAT-1:0] b_hdr_r;
  seg_info_t b_info_r[MAX_HDRS_PER_BEAT];
  seg_info_t b_open_r;
  logic walk_extra;
  logic b_extra_r;

  assign a_hdr_ll = a_beat_r[2];

  // Header positions stop at the bulk end word in the last beat
  always_comb begin
    if (a_idx_r == LAST_BEAT) limit = pos_t'(bulk_end_word(i_slot_fec[a_slot_r])) - pos_t'(47);
    else limit = BEAT_END;
  end

  always_comb begin
    logic more;
    more = 1'b1;
    if (a_idx_r == '0) walk_pos[0] = a_hdr_ll ? BEAT_END : pos_t'(1);
    else walk_pos[0] = cursor_r;
    for (int k = 0; k < MAX_HDRS_PER_BEAT; k++) begin
      more = more && (walk_pos[k] < limit);
      walk_hdr[k] = more;
      walk_info[k] = a_info_r[walk_pos[k][3:0]];
      walk_pos[k+1] = more ? a_next_r[walk_pos[k][3:0]] : walk_pos[k];
    end
  end

  assign walk_extra = walk_hdr[MAX_HDRS_PER_BEAT-1] && (walk_pos[MAX_HDRS_PER_BEAT] < limit);

  always_comb begin
    cursor_nxt = (walk_pos[MAX_HDRS_PER_BEAT] >= BEAT_END) ?
        walk_pos[MAX_HDRS_PER_BEAT] - BEAT_END : '0;
    open_nxt = (a_idx_r == '0) ? '0 : open_r;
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
      b_valid_r <= a_valid_r;
      if (a_valid_r) begin
        cursor_r <= cursor_nxt;
        open_r   <= open_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_idx_r   <= a_idx_r;
      b_slot_r  <= a_slot_r;
      b_beat_r  <= a_beat_r;
      b_limit_r <= limit;
      b_pos_r   <= walk_pos;
      b_hdr_r   <= walk_hdr;
      b_info_r  <= walk_info;
      b_open_r  <= (a_idx_r == '0) ? '0 : open_r;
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
  // The CRC verdict is read here, three cycles after the beat left the decoder,
  // which covers a correction term that arrives two cycles after the status.
  // verilator lint_off UNUSEDSIGNAL
  // The LL bit and the reserved control bits play no part here
  kd_hdr_t c_hdr;
  kd_ctrl_word_t c_ctrl;
  // verilator lint_on UNUSEDSIGNAL
  logic flit_start;
  logic pass_now;
  logic payload_now;
  kd_seq_t seq_diff;
  logic deliver_now;
  logic gap_now;
  logic nak_cause;
  logic flit_deliver;
  logic flit_pass;
  logic flit_control;

  logic deliver_r;
  logic flit_pass_r;
  logic flit_control_r;
  kd_seq_t expected_r;
  kd_seq_t expected_nxt;
  logic ack_valid_r;
  logic ack_valid_nxt;
  logic episode_r;
  logic episode_nxt;
  logic nak_pending_r;
  logic nak_pending_nxt;

  assign c_hdr = kd_hdr_t'(c_beat_r[31:0]);
  assign c_ctrl = kd_ctrl_word_t'(c_ctrl_word_r);
  assign flit_start = c_valid_r && (c_idx_r == '0);
  assign pass_now = i_slot_pass[c_slot_r];
  assign payload_now = pass_now && (c_hdr.ftype == FT_PAYLOAD);
  assign seq_diff = c_hdr.seq - expected_r;
  assign deliver_now = payload_now && (seq_diff == '0);
  // Behind the expected number is a duplicate, ahead of it a gap
  assign gap_now = payload_now && (seq_diff != '0) && !seq_diff[SEQ_W-1];
  assign nak_cause = flit_start && (!pass_now || gap_now);

  assign flit_deliver = flit_start ? deliver_now : deliver_r;
  assign flit_pass = flit_start ? pass_now : flit_pass_r;
  assign flit_control = flit_start ? (c_hdr.ftype == FT_CONTROL) : flit_control_r;

  always_comb begin
    expected_nxt    = expected_r;
    ack_valid_nxt   = ack_valid_r;
    episode_nxt     = episode_r;
    nak_pending_nxt = nak_pending_r;
    if (i_nak_sent) nak_pending_nxt = 1'b0;
    if (flit_start && deliver_now) begin
      expected_nxt  = expected_r + 1'b1;
      ack_valid_nxt = 1'b1;
      episode_nxt   = 1'b0;
    end
    if (nak_cause && !episode_r) begin
      episode_nxt     = 1'b1;
      nak_pending_nxt = 1'b1;
    end
    if (i_init) begin
      expected_nxt    = '0;
      ack_valid_nxt   = 1'b0;
      episode_nxt     = 1'b0;
      nak_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deliver_r      <= 1'b0;
      flit_pass_r    <= 1'b0;
      flit_control_r <= 1'b0;
      expected_r     <= '0;
      ack_valid_r    <= 1'b0;
      episode_r      <= 1'b0;
      nak_pending_r  <= 1'b0;
    end else begin
      if (flit_start) begin
        deliver_r      <= deliver_now;
        flit_pass_r    <= pass_now;
        flit_control_r <= (c_hdr.ftype == FT_CONTROL);
      end
      expected_r    <= expected_nxt;
      ack_valid_r   <= ack_valid_nxt;
      episode_r     <= episode_nxt;
      nak_pending_r <= nak_pending_nxt;
    end
  end

  assign o_local_ack = expected_r - 1'b1;
  assign o_local_ack_valid = ack_valid_r;
  assign o_nak_pending = nak_pending_r;

  // WINDOW RETIRE
  // Delivering seq opens seq + 64 at the top of the window, whose low bits name seq - 64.
  logic seq_retire_valid_r;
  logic [ACK_W-1:0] seq_retire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seq_retire_valid_r <= 1'b0;
    else seq_retire_valid_r <= flit_start && deliver_now && !i_init;
  end

  always_ff @(posedge i_clk) begin
    if (flit_start) seq_retire_r <= c_hdr.seq[ACK_W-1:0] + ACK_W'(REPLAY_FLITS);
  end

  assign o_seq_retire_valid = seq_retire_valid_r;
  assign o_seq_retire = seq_retire_r;

  // HEADER AND CONTROL OUTPUTS
  logic peer_valid_r;
  logic [ACK_W-1:0] peer_ack_r;
  logic peer_nak_r;
  logic [2:0] peer_credit_class_r;
  logic [CREDIT_W-1:0] peer_credit_count_r;
  logic rx_sw_valid_r;
  kd_mode_t rx_sw_mode_r;
  logic [7:0] rx_sw_flit_num_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_valid_r  <= 1'b0;
      rx_sw_valid_r <= 1'b0;
    end else begin
      peer_valid_r  <= flit_start && pass_now;
      rx_sw_valid_r <= c_valid_r && c_ctrl_r && flit_control && flit_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flit_start) begin
      peer_ack_r          <= c_hdr.ack;
      peer_nak_r          <= c_hdr.nak;
      peer_credit_class_r <= c_hdr.credit_class;
      peer_credit_count_r <= c_hdr.credit_count;
    end
    if (c_valid_r && c_ctrl_r) begin
      rx_sw_mode_r     <= c_ctrl.mode;
      rx_sw_flit_num_r <= i_slot_flit_num[c_slot_r] + c_ctrl.slots_left;
    end
  end

  assign o_peer_ack_valid    = peer_valid_r;
  assign o_peer_ack          = peer_ack_r;
  assign o_peer_nak          = peer_nak_r;
  assign o_peer_credit_valid = peer_valid_r;
  assign o_peer_credit_class = peer_credit_class_r;
  assign o_peer_credit_count = peer_credit_count_r;
  assign o_rx_sw_valid       = rx_sw_valid_r;
  assign o_rx_sw_mode        = rx_sw_mode_r;
  assign o_rx_sw_flit_num    = rx_sw_flit_num_r;

  // LINE OFFSETS AND ALIGNMENT
  // Every message starts a line, so each class only needs the word offset of
  // its open line; fragments of one class in a beat chain through it.
  logic [NUM_CLASSES-1:0][3:0] line_off_r;
  logic [NUM_CLASSES-1:0][3:0] line_off_nxt;
  logic [FRAGS_PER_BEAT-1:0][3:0] frag_off;
  logic [FRAGS_PER_BEAT-1:0][3:0] frag_off_after;
  kd_beat_t [FRAGS_PER_BEAT-1:0] frag_aligned;
  kd_frag_t [FRAGS_PER_BEAT-1:0] frag_out;

  always_comb begin
    logic [NUM_CLASSES-1:0][3:0] class_off;
    class_off = line_off_r;
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      frag_off[j] = c_frag_r[j].som ? 4'd0 : class_off[c_frag_r[j].cls];
      frag_off_after[j] = c_frag_r[j].eom ? 4'd0 : frag_off[j] + c_frag_r[j].words[3:0];
      if (c_frag_r[j].valid) class_off[c_frag_r[j].cls] = frag_off_after[j];
      frag_out[j] = c_frag_r[j];
      frag_out[j].valid = c_valid_r && c_frag_r[j].valid && flit_deliver;
    end
    line_off_nxt = (c_valid_r && flit_deliver) ? class_off : line_off_r;
    if (i_init) line_off_nxt = '0;
  end

  always_comb begin
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      logic [3:0] shift;
      shift = c_frag_r[j].first - frag_off[j];
      for (int w = 0; w < BEAT_WORDS; w++) begin
        frag_aligned[j][32*w+:32] = beat_word(c_beat_r, 4'(w) + shift);
      end
    end
  end

  logic [FRAGS_PER_BEAT-1:0] frag_valid_r;
  kd_frag_t [FRAGS_PER_BEAT-1:0] frag_r;
  logic [FRAGS_PER_BEAT-1:0][3:0] frag_off_r;
  kd_beat_t [FRAGS_PER_BEAT-1:0] frag_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_off_r   <= '0;
      frag_valid_r <= '0;
    end else begin
      line_off_r <= line_off_nxt;
      for (int j = 0; j < FRAGS_PER_BEAT; j++) frag_valid_r[j] <= frag_out[j].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      frag_r      <= frag_out;
      frag_off_r  <= frag_off;
      frag_data_r <= frag_aligned;
    end
  end

  always_comb begin
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      o_frag[j] = frag_r[j];
      o_frag[j].valid = frag_valid_r[j];
    end
  end

  assign o_frag_offset = frag_off_r;
  assign o_frag_data   = frag_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Beats follow their status, and the verdict is in by stage D
  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r |-> i_slot_known[a_slot_r]);
  a_verdict_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flit_start |-> i_slot_done[c_slot_r]);
  // Beats of a flit arrive in order
  logic [BEAT_IDX_W-1:0] beat_expect_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_expect_r <= '0;
    else if (i_beat_valid) beat_expect_r <= i_beat_idx + 1'b1;
  end
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (i_beat_idx == beat_expect_r));
  // At most three segment headers in one beat of a good flit
  a_header_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c_valid_r && flit_pass) |-> !c_extra_r);
  // At most three data fragments per beat
  a_fragment_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c_valid_r && flit_pass) |-> !c_frag_over_r);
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
  a_nak_sent_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nak_sent |-> nak_pending_r);
`endif

endmodule
