// Shared widths, flit layout and inter-unit bus types of the adapter.
package kd_pkg;

  // LANES AND BEATS
  localparam int unsigned DATA_LANES = 16;
  localparam int unsigned SPARE_LANES = 2;
  localparam int unsigned PHY_LANES = DATA_LANES + SPARE_LANES;
  localparam int unsigned LANE_W = 32;
  localparam int unsigned BEAT_W = DATA_LANES * LANE_W;  // 512
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;  // 64
  localparam int unsigned BEAT_WORDS = BEAT_W / 32;  // 16
  localparam int unsigned FLIT_BEATS = 4;
  localparam int unsigned FLIT_WORDS = FLIT_BEATS * BEAT_WORDS;  // 64
  localparam int unsigned FLIT_BYTES = FLIT_WORDS * 4;  // 256
  localparam int unsigned WORD_IDX_W = $clog2(FLIT_WORDS);  // 6
  localparam int unsigned BEAT_IDX_W = $clog2(FLIT_BEATS);  // 2

  typedef logic [BEAT_W-1:0] kd_beat_t;
  typedef logic [31:0] kd_word_t;

  // FEC AND WIDTH MODES
  typedef enum logic [1:0] {
    FEC_OFF = 2'd0,  // t = 0
    FEC_P8  = 2'd1,  // t = 4, 8 parity symbols per codeword
    FEC_P16 = 2'd2   // t = 8, 16 parity symbols per codeword
  } kd_fec_e;

  typedef enum logic {
    WIDTH_X16 = 1'b0,
    WIDTH_X8  = 1'b1
  } kd_width_e;

  typedef struct packed {
    kd_width_e width;
    kd_fec_e   fec;
  } kd_mode_t;

  // Correctable symbols per codeword
  function automatic logic [3:0] fec_t(kd_fec_e fec);
    case (fec)
      FEC_P8:  return 4'd4;
      FEC_P16: return 4'd8;
      default: return 4'd0;
    endcase
  endfunction

  // Flit word holding the CRC: 63 - t
  function automatic logic [WORD_IDX_W-1:0] crc_word(kd_fec_e fec);
    return WORD_IDX_W'(63 - fec_t(fec));
  endfunction

  // Last word of the slot space: 62 - t
  function automatic logic [WORD_IDX_W-1:0] bulk_end_word(kd_fec_e fec);
    return WORD_IDX_W'(62 - fec_t(fec));
  endfunction

  // Bytes covered by the CRC: 0 .. 251 - 4t
  function automatic logic [8:0] crc_span_bytes(kd_fec_e fec);
    return 9'(252 - 4 * fec_t(fec));
  endfunction

  // FLIT HEADER (WORD 0)
  typedef enum logic [1:0] {
    FT_IDLE    = 2'd0,
    FT_PAYLOAD = 2'd1,
    FT_CONTROL = 2'd2,
    FT_SPLIT   = 2'd3   // payload with a segment boundary at word 32
  } kd_flit_type_e;

  localparam int unsigned SEQ_W = 10;
  localparam int unsigned ACK_W = 7;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned REPLAY_FLITS = 64;

  typedef logic [SEQ_W-1:0] kd_seq_t;

  // Bit 0 is the least significant bit of flit byte 0
  typedef struct packed {
    logic [CREDIT_W-1:0] credit_count;  // [31:24] cumulative freed units mod 256
    logic [2:0]          credit_class;  // [23:21]
    logic                nak;           // [20]
    logic [ACK_W-1:0]    ack;           // [19:13] low bits of the acked sequence
    kd_seq_t             seq;           // [12:3]
    logic                ll;            // [2] LL message in words 1 to 15
    kd_flit_type_e       ftype;         // [1:0]
  } kd_hdr_t;

  // BULK CLASSES
  localparam int unsigned NUM_CLASSES = 8;

  typedef enum logic [2:0] {
    CL_WREQ  = 3'd0,  // AW with its W beats
    CL_RREQ  = 3'd1,  // AR
    CL_RRESP = 3'd2,  // R beats
    CL_WRESP = 3'd3,  // B
    CL_STR0  = 3'd4,
    CL_STR1  = 3'd5,
    CL_STR2  = 3'd6,
    CL_STR3  = 3'd7
  } kd_class_e;

  // Receive buffer lines per class (one credit unit is one 64-byte line)
  localparam int unsigned LINE_W = 512;
  localparam int unsigned STREAM_BUF_LINES = 128;
  localparam int unsigned WREQ_BUF_LINES = 128;
  localparam int unsigned RREQ_BUF_LINES = 32;
  localparam int unsigned RRESP_BUF_LINES = 128;
  localparam int unsigned WRESP_BUF_LINES = 32;

  function automatic logic [7:0] class_buf_lines(kd_class_e cls);
    case (cls)
      CL_WREQ:  return 8'(WREQ_BUF_LINES);
      CL_RREQ:  return 8'(RREQ_BUF_LINES);
      CL_RRESP: return 8'(RRESP_BUF_LINES);
      CL_WRESP: return 8'(WRESP_BUF_LINES);
      default:  return 8'(STREAM_BUF_LINES);
    endcase
  endfunction

  // SEGMENT HEADER
  typedef enum logic [3:0] {
    SK_NULL    = 4'd0,  // pad: length counts the words that follow
    SK_CONTROL = 4'd1,  // mode-switch countdown
    SK_LL_WIN  = 4'd2,  // LL window in beat 2 at x8, skipped like a null segment
    SK_BULK    = 4'd8   // bulk class in the low three bits (8 to 15)
  } kd_seg_kind_e;

  typedef struct packed {
    logic [15:0] rsvd;    // [31:16] zero
    logic [7:0]  length;  // [15:8] bulk: data bytes; null: words; control: 1
    logic [1:0]  rsvd_b;  // [7:6] zero
    logic        eom;     // [5] message ends in this segment
    logic        som;     // [4] message starts in this segment
    logic [3:0]  kind;    // [3:0] kd_seg_kind_e, or SK_BULK | class
  } kd_seg_hdr_t;

  // Segment headers per beat: the packer places at most two, a replay pad adds one
  localparam int unsigned PACK_HDRS_PER_BEAT = 2;
  localparam int unsigned MAX_HDRS_PER_BEAT = 3;
  // Receive buffer lines that one flit may write per class
  localparam int unsigned MAX_LINES_PER_FLIT = 4;

  // Control segment data word
  typedef struct packed {
    logic [15:0] rsvd;        // [31:16] zero
    logic [7:0]  slots_left;  // [15:8] flit slots from this flit to the switch
    logic [1:0]  index;       // [7:6] 0 to 3
    logic [2:0]  rsvd_b;      // [5:3] zero
    kd_mode_t    mode;        // [2:0] target mode
  } kd_ctrl_word_t;

  // Slots from the first control flit to the switch
  localparam int unsigned SWITCH_SLOTS = 24;
  localparam int unsigned CTRL_FLITS = 4;

  // LL MESSAGE
  localparam int unsigned LL_BYTES = 56;
  localparam int unsigned LL_W = LL_BYTES * 8;  // 448
  localparam int unsigned LL_TAG_W = 8;
  localparam int unsigned LL_LEN_W = 6;
  localparam int unsigned LL_IDX_W = 4;
  localparam int unsigned LL_OUT_W = 256;
  localparam int unsigned LL_NUM_W = 16;  // message number, modulo 2^16
  localparam int unsigned LL_WINDOW = 32;  // delivered numbers kept at the receiver

  typedef logic [LL_NUM_W-1:0] kd_ll_num_t;

  // LL window of an x8 flit: kind 2 header in word 32, descriptor in word 33, message from word 34
  localparam int unsigned SPLIT_WORD = 32;
  localparam int unsigned WIN_BEAT = 2;
  localparam int unsigned WIN_WORDS = 15;  // words after the window header
  localparam kd_seg_hdr_t LL_WIN_HDR = '{length: 8'(WIN_WORDS), kind: SK_LL_WIN, default: '0};
  localparam int unsigned WIN_MSG_BYTE = 136;  // flit byte of message byte 0

  typedef struct packed {
    kd_ll_num_t          number;  // [31:16] message number
    logic [1:0]          rsvd;    // [15:14] zero
    logic [LL_LEN_W-1:0] length;  // [13:8] bytes, 1 to 56
    logic [LL_TAG_W-1:0] tag;     // [7:0]
  } kd_ll_desc_t;

  typedef enum logic [1:0] {
    LLV_COMMIT    = 2'd0,
    LLV_CORRECTED = 2'd1,  // poison: a correction touched beat 0, final copy follows
    LLV_BAD       = 2'd2,  // poison: uncorrectable or CRC failed
    LLV_ABORTED   = 2'd3   // poison: cut by retrain or link-down
  } kd_llv_reason_e;

  // What the LL tap emitted for one received flit
  typedef struct packed {
    logic                emitted;
    logic [LL_TAG_W-1:0] tag;
    logic [LL_IDX_W-1:0] index;
  } kd_ll_meta_t;

  // TRANSMIT CLASS QUEUE TO PACKER
  // A window onto the next 16 words of one class, word 0 first. The packer
  // takes 0 to avail words per cycle.
  typedef struct packed {
    logic [4:0]   avail;      // words valid in the window, 0 to 16
    logic         eom;        // the message ends inside the window
    logic [3:0]   eom_word;   // window index of the last word of the message
    logic [1:0]   eom_bytes;  // bytes used in that word, minus one
    logic [511:0] data;
  } kd_txq_t;

  // MESSAGE LINE STREAM (bridge side of transmit queues and receive buffers)
  typedef struct packed {
    logic              som;
    logic              eom;
    logic [5:0]        bytes;  // bytes in this line minus one (63 for a full line)
    logic [LINE_W-1:0] data;
  } kd_line_t;

  // RECEIVE FRAGMENTS TO CLASS BUFFERS
  // One beat of a delivered flit carries up to three fragments.
  typedef struct packed {
    logic      valid;
    kd_class_e cls;
    logic [3:0] first;      // first data word in the beat
    logic [4:0] words;      // 1 to 16
    logic       som;
    logic       eom;
    logic [1:0] last_bytes; // bytes used in the last word minus one, with eom
  } kd_frag_t;

  localparam int unsigned FRAGS_PER_BEAT = 3;

  // RECEIVE LINE PLAN
  // Each word of a class buffer line comes from the open line or from one of the class's two
  // fragments in the beat. The plan names the source of every word, and the buffer applies it to data.
  localparam int unsigned LINES_PER_BEAT = 3;  // lines one beat can complete in one class

  typedef enum logic [1:0] {
    SRC_OPEN   = 2'd0,  // open line before the beat
    SRC_FIRST  = 2'd1,  // first fragment of the class in the beat
    SRC_SECOND = 2'd2   // second fragment
  } kd_word_src_e;

  typedef struct packed {
    logic                          som;
    logic                          eom;
    logic [5:0]                    bytes;  // bytes in the line minus one
    kd_word_src_e [BEAT_WORDS-1:0] src;
  } kd_lane_plan_t;

  typedef struct packed {
    logic [1:0]                         lines;     // lines completed, in lane order
    logic [FRAGS_PER_BEAT-1:0]          first;     // one-hot slot of the first fragment
    logic [FRAGS_PER_BEAT-1:0]          second;    // one-hot slot of the second fragment
    logic                               held;      // a partial line was open before the beat
    kd_word_src_e [BEAT_WORDS-1:0]      open_src;  // open line after the beat
    kd_lane_plan_t [LINES_PER_BEAT-1:0] lane;
  } kd_line_plan_t;

  // DECODER STATUS
  localparam int unsigned MAX_ERRS = 16;  // two codewords of t = 8

  typedef struct packed {
    logic       valid;
    logic [7:0] pos;    // flit byte index
    logic [7:0] value;  // XOR pattern applied to that byte
  } kd_err_t;

  localparam int unsigned RX_SLOT_W = 4;  // decoder flit buffer index

  typedef struct packed {
    logic [RX_SLOT_W-1:0]      slot;
    kd_fec_e                   fec;
    logic                      uncorrectable;
    logic                      corrected;
    logic                      beat0_touched;
    logic [4:0]                err_count;
    kd_err_t [MAX_ERRS-1:0]    errs;
    logic [DATA_LANES-1:0]     lane_hits;  // logical lanes with a corrected symbol
    kd_ll_meta_t               ll;
    logic [7:0]                flit_num;   // receive flit slot count from the lane layer
  } kd_dec_status_t;

  // LINK CONTROL
  typedef enum logic [3:0] {
    LS_DISABLED = 4'd0,
    LS_PARAM    = 4'd1,
    LS_TRAIN    = 4'd2,
    LS_ALIGN    = 4'd3,
    LS_UP       = 4'd4,
    LS_SWITCH   = 4'd5,
    LS_REPAIR   = 4'd6,
    LS_RETRAIN  = 4'd7,
    LS_DRAIN    = 4'd8,
    LS_DOWN     = 4'd9
  } kd_link_state_e;

  // Sequence arithmetic
  function automatic kd_seq_t seq_add(kd_seq_t a, kd_seq_t b);
    return a + b;
  endfunction

  // Expand a 7-bit ack against the last acked sequence number
  function automatic kd_seq_t ack_expand(kd_seq_t last_acked, logic [ACK_W-1:0] ack);
    kd_seq_t diff;
    diff = kd_seq_t'({3'b000, ack - last_acked[ACK_W-1:0]});
    return last_acked + diff;
  endfunction

endpackage
