// Systematic RS encoder for one codeword, 32 symbols per beat, parity stage groups enabled by mode.
module kd_rs_enc
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_fec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [BEAT_IDX_W-1:0] i_beat_idx,
    input kd_fec_e i_fec,  // sampled with beat 0
    input gf_t [RS_LANE-1:0] i_symbols,  // index 0 is the first symbol of the beat
    input gf_t [1:0] i_crc_symbols,  // CRC symbols of the last beat, first one at index 0
    output gf_t [RS_PAR_MAX-1:0] o_parity  // index = degree, valid with the last beat
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam int unsigned P8_SYMS = 8;
  localparam int unsigned P8_W = P8_SYMS * 8;
  localparam int unsigned CRC_SYMS = 2;

  localparam rs_upd_mask_t UPD_MASK_P8 = rs_update_mask(P8_SYMS);
  localparam rs_upd_mask_t UPD_MASK_P16 = rs_update_mask(RS_PAR_MAX);
  localparam rs_crc_mask_t CRC_MASK_P8 = rs_crc_mask(P8_SYMS);
  localparam rs_crc_mask_t CRC_MASK_P16 = rs_crc_mask(RS_PAR_MAX);

  kd_fec_e fec_r;
  kd_fec_e flit_fec;
  gf_t [RS_PAR_MAX-1:0] state_r;
  gf_t [RS_PAR_MAX-1:0] state_in;
  gf_t [RS_LANE-1:0] data;
  logic [RS_IN_W-1:0] upd_in;
  logic [RS_STATE_W-1:0] upd_p8;
  logic [RS_STATE_W-1:0] upd_p16;
  logic [RS_STATE_W-1:0] crc_p8;
  logic [RS_STATE_W-1:0] crc_p16;
  logic [RS_STATE_W-1:0] upd;
  logic [RS_STATE_W-1:0] parity;
  logic last_beat;
  logic group0_en;
  logic group1_en;

  assign last_beat = (i_beat_idx == LAST_BEAT);

  // FLIT MODE
  // The last beat reads the registered mode only, which keeps the mode input
  // off the parity path.
  assign flit_fec  = (i_beat_idx == '0) ? i_fec : fec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fec_r <= FEC_OFF;
    end else if (i_valid && i_beat_idx == '0) begin
      fec_r <= i_fec;
    end
  end

  // LAST BEAT MASKING
  // CRC and parity positions of the last beat enter as zero. The CRC symbols
  // are added through their own small tree.
  always_comb begin
    data = i_symbols;
    if (last_beat) begin
      for (int j = 0; j < RS_LANE; j++) begin
        if ((fec_r == FEC_P8 && j >= RS_LANE - P8_SYMS - CRC_SYMS) ||
            (fec_r == FEC_P16 && j >= RS_LANE - RS_PAR_MAX - CRC_SYMS)) begin
          data[j] = '0;
        end
      end
    end
  end

  assign state_in = (i_beat_idx == '0) ? '0 : state_r;
  assign upd_in   = {state_in, data};

  // UPDATE TREES
  for (genvar k = 0; k < P8_W; k++) begin : g_upd_p8
    assign upd_p8[k] = ^(upd_in[RS_DATA_W+P8_W-1:0] & UPD_MASK_P8[k][RS_DATA_W+P8_W-1:0]);
    assign crc_p8[k] = ^(i_crc_symbols & CRC_MASK_P8[k]);
  end
  assign upd_p8[RS_STATE_W-1:P8_W] = '0;
  assign crc_p8[RS_STATE_W-1:P8_W] = '0;

  for (genvar k = 0; k < RS_STATE_W; k++) begin : g_upd_p16
    assign upd_p16[k] = ^(upd_in & UPD_MASK_P16[k]);
    assign crc_p16[k] = ^(i_crc_symbols & CRC_MASK_P16[k]);
  end

  assign upd = (flit_fec == FEC_P16) ? upd_p16 : upd_p8;

  // STAGE GROUPS
  // The remainder register is split into groups of eight stages as in the
  // stage-enabled RS(255,k) encoder of "Codificador RS(255,k) en hardware
  // reconfigurable orientado a radio cognitivo" (section 2, "Diseño del
  // codificador RS(255,k)"), unrolled here to 32 symbols per cycle. Group 0
  // runs in both FEC modes with that mode's coefficients, group 1 only at 16
  // parity symbols.
  assign group0_en = i_valid && !last_beat && (flit_fec != FEC_OFF);
  assign group1_en = i_valid && !last_beat && (flit_fec == FEC_P16);

  always_ff @(posedge i_clk) begin
    if (group0_en) state_r[RS_GROUP-1:0] <= upd[RS_GROUP*8-1:0];
    if (group1_en) state_r[RS_PAR_MAX-1:RS_GROUP] <= upd[RS_STATE_W-1:RS_GROUP*8];
  end

  // PARITY OUT
  assign parity   = (fec_r == FEC_P16) ? (upd_p16 ^ crc_p16) : (upd_p8 ^ crc_p8);
  assign o_parity = parity;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fec_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_beat_idx == '0 |-> i_fec inside {FEC_OFF, FEC_P8, FEC_P16});
  a_crc_symbols_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && last_beat && fec_r != FEC_OFF |-> !$isunknown(
      i_crc_symbols
  ));
`endif

endmodule
