// Lane-layer encodings shared by the lane layer and the training controller.
package kd_lane_pkg;

  // Shared by the lane layer and the training controller; a unit built alone uses only part
  // verilator lint_off UNUSEDPARAM

  import kd_pkg::*;

  // LANE INDICES
  localparam int unsigned PHY_LANE_W = 5;  // physical lane 0 to 17
  localparam int unsigned LOG_LANE_W = 4;  // logical lane 0 to 15
  localparam int unsigned MAX_SKEW = 4;  // cycles of deskew per lane
  localparam int unsigned SKEW_W = 3;
  localparam int unsigned SYM_CNT_W = 5;  // corrected symbols per lane and flit, 0 to 16
  localparam int unsigned FLIT_HIST_W = 4;  // flits a decoder status may lag its flit, log2
  localparam int unsigned LOSS_FLITS = 8;  // uncorrectable flits in a row that end the alignment
  localparam int unsigned LOSS_FAIL_FLITS = 256;  // flits in a row failing either way, the same
  localparam int unsigned CRC_DELAY = 3;  // decoder status to the link layer's CRC failure
  localparam int unsigned CRC_DELAY_MAX = 6;  // the same when the CRC term takes two passes

  typedef logic [PHY_LANES-1:0] kd_lane_mask_t;
  typedef logic [DATA_LANES-1:0][PHY_LANE_W-1:0] kd_rx_sel_t;

  // Source of one transmit lane
  typedef struct packed {
    logic                  en;
    logic [LOG_LANE_W-1:0] lane;
  } kd_tx_src_t;

  typedef kd_tx_src_t [PHY_LANES-1:0] kd_tx_map_t;

  // TRANSMIT LANE CONTENT
  typedef enum logic [1:0] {
    TXC_QUIET = 2'd0,  // zeros
    TXC_TRAIN = 2'd1,  // training words
    TXC_END   = 2'd2,  // end-of-training words
    TXC_DATA  = 2'd3   // end words until the first beat, then flits
  } kd_txc_e;

  // TRAINING WORDS
  localparam logic [7:0] TW_TRAIN = 8'hC5;
  localparam logic [7:0] TW_END = 8'h3A;

  typedef struct packed {
    logic [7:0]            code;   // [31:24] TW_TRAIN or TW_END
    logic [2:0]            rsvd;   // [23:21] zero
    logic [PHY_LANE_W-1:0] lane;   // [20:16] transmit physical lane
    logic [7:0]            count;  // [15:8] common to all lanes, +1 per cycle
    logic [7:0]            check;  // [7:0]
  } kd_train_word_t;

  function automatic logic [7:0] tw_check(logic [7:0] code, logic [PHY_LANE_W-1:0] lane,
                                          logic [7:0] count);
    return code ^ {lane[2:0], lane} ^ {count[3:0], count[7:4]} ^ 8'h96;
  endfunction

  function automatic kd_train_word_t tw_make(logic [7:0] code, logic [PHY_LANE_W-1:0] lane,
                                             logic [7:0] count);
    kd_train_word_t word;
    word.code  = code;
    word.rsvd  = '0;
    word.lane  = lane;
    word.count = count;
    word.check = tw_check(code, lane, count);
    return word;
  endfunction

  function automatic logic tw_is(logic [LANE_W-1:0] data, logic [7:0] code);
    kd_train_word_t word;
    word = kd_train_word_t'(data);
    return (word.code == code) && (word.rsvd == '0) && (word.check == tw_check(
        word.code, word.lane, word.count
    ));
  endfunction

  // MODES
  localparam kd_mode_t MODE_BASE = '{width: WIDTH_X16, fec: FEC_OFF};

  // A reserved FEC code counts as FEC off
  function automatic kd_mode_t mode_clean(kd_mode_t mode);
    kd_mode_t clean;
    clean = mode;
    if (mode.fec != FEC_OFF && mode.fec != FEC_P8 && mode.fec != FEC_P16) clean.fec = FEC_OFF;
    return clean;
  endfunction

  // Keep the width within what the lanes allow
  function automatic kd_mode_t mode_fit(kd_mode_t mode, logic x16_ok);
    kd_mode_t fit;
    fit = mode;
    if (!x16_ok) fit.width = WIDTH_X8;
    return fit;
  endfunction

  // Lane mask seen from the other end of a reversed connection
  function automatic kd_lane_mask_t mask_flip(kd_lane_mask_t mask);
    kd_lane_mask_t flipped;
    for (int p = 0; p < PHY_LANES; p++) flipped[p] = mask[PHY_LANES-1-p];
    return flipped;
  endfunction

  // Slot space rank of a mode: larger means more bytes for the link layer
  function automatic logic [1:0] slot_rank(kd_fec_e fec);
    case (fec)
      FEC_OFF: return 2'd2;
      FEC_P8:  return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // SIDEBAND MESSAGES
  // Eight bytes: type, sequence, five payload bytes (low byte first), CRC-8.
  localparam int unsigned SB_BYTES = 8;
  localparam int unsigned SB_PAYLOAD_W = 40;
  localparam logic [7:0] SB_ACK_BIT = 8'h80;

  typedef enum logic [7:0] {
    SB_PARAM   = 8'h11,  // leader strap, capabilities, requested mode
    SB_MAP     = 8'h22,  // transmit lanes the receiver cannot use
    SB_RETRAIN = 8'h33,  // retrain, with the sender's switch state
    SB_SWITCH  = 8'h44,  // mode switch request
    SB_REPAIR  = 8'h55,  // move a logical lane to a spare
    SB_DOWN    = 8'h66,  // link-down
    SB_READY   = 8'h77,  // receiver configured and looking for the first flit
    SB_ALIVE   = 8'h08   // sent on an idle sideband, never acknowledged
  } kd_sb_type_e;

  typedef struct packed {
    logic [7:0]              crc;      // byte 7
    logic [SB_PAYLOAD_W-1:0] payload;  // bytes 2 to 6
    logic [7:0]              seq;      // byte 1
    logic [7:0]              mtype;    // byte 0
  } kd_sb_msg_t;

  // CRC-8, polynomial x^8 + x^2 + x + 1, initial value zero
  function automatic logic [7:0] crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] c;
    c = crc ^ data;
    for (int i = 0; i < 8; i++) c = c[7] ? ((c << 1) ^ 8'h07) : (c << 1);
    return c;
  endfunction

  // Switch state carried by a retrain message
  typedef struct packed {
    kd_mode_t new_mode;  // [6:4] mode last agreed
    kd_mode_t old_mode;  // [3:1] mode before an unfinished switch
    logic     busy;      // [0] switch unfinished here
  } kd_sw_state_t;

  // verilator lint_on UNUSEDPARAM

endpackage
