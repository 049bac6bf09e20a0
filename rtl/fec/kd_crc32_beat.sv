// Flit CRC-32 at one beat per cycle, with the last beat's result combinational.
module kd_crc32_beat
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_fec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  kd_beat_t                  i_beat,
    input  logic     [BEAT_IDX_W-1:0] i_beat_idx,
    input  kd_fec_e                   i_fec,       // sampled with beat 0
    output logic     [     CRC_W-1:0] o_crc        // zlib CRC of the span, valid with beat 3
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam logic [BEAT_IDX_W-1:0] PRE_BEAT = BEAT_IDX_W'(FLIT_BEATS - 2);

  localparam crc_beat_mask_t BEAT_MASK = crc_beat_mask();
  localparam crc_tail_mask_t TAIL_MASK = crc_tail_mask();
  localparam crc_skip_mask_t SKIP_MASK_OFF = crc_skip_mask(CRC_TAIL_BYTES);
  localparam crc_skip_mask_t SKIP_MASK_P8 = crc_skip_mask(CRC_TAIL_BYTES - 16);
  localparam crc_skip_mask_t SKIP_MASK_P16 = crc_skip_mask(CRC_TAIL_BYTES - 32);

  kd_fec_e fec_r;
  logic [CRC_W-1:0] crc_in;
  logic [CRC_W-1:0] crc_nxt;
  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] skip_off;
  logic [CRC_W-1:0] skip_p8;
  logic [CRC_W-1:0] skip_p16;
  logic [CRC_W-1:0] tail_base_nxt;
  logic [CRC_W-1:0] tail_base_r;
  logic [CRC_TAIL_W-1:0] tail_data;
  logic [CRC_W-1:0] tail_crc;

  // FLIT MODE
  // Only beats 2 and 3 depend on the mode, so the registered copy is enough
  // and keeps the mode input off the last beat's path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fec_r <= FEC_OFF;
    end else if (i_valid && i_beat_idx == '0) begin
      fec_r <= i_fec;
    end
  end

  // FULL BEATS
  assign crc_in = (i_beat_idx == '0) ? CRC_INIT : crc_r;

  for (genvar k = 0; k < CRC_W; k++) begin : g_beat
    assign crc_nxt[k] = ^({crc_in, i_beat} & BEAT_MASK[k]);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_beat_idx != LAST_BEAT) crc_r <= crc_nxt;
  end

  // LAST BEAT STATE TERM
  // The state after beat 2 is carried over the last beat's span while beat 2
  // is still in flight, so beat 3 only adds its own data tree.
  for (genvar k = 0; k < CRC_W; k++) begin : g_skip
    assign skip_off[k] = ^(crc_nxt & SKIP_MASK_OFF[k]);
    assign skip_p8[k]  = ^(crc_nxt & SKIP_MASK_P8[k]);
    assign skip_p16[k] = ^(crc_nxt & SKIP_MASK_P16[k]);
  end

  always_comb begin
    case (fec_r)
      FEC_P8:  tail_base_nxt = skip_p8 ^ CRC_XOR_OUT;
      FEC_P16: tail_base_nxt = skip_p16 ^ CRC_XOR_OUT;
      default: tail_base_nxt = skip_off ^ CRC_XOR_OUT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_beat_idx == PRE_BEAT) tail_base_r <= tail_base_nxt;
  end

  // LAST BEAT DATA TERM
  // The span is right-aligned to byte 59 so that one tree serves every mode.
  always_comb begin
    case (fec_r)
      FEC_P8:  tail_data = {i_beat[CRC_TAIL_W-1-128:0], 128'h0};
      FEC_P16: tail_data = {i_beat[CRC_TAIL_W-1-256:0], 256'h0};
      default: tail_data = i_beat[CRC_TAIL_W-1:0];
    endcase
  end

  for (genvar k = 0; k < CRC_W; k++) begin : g_tail
    assign tail_crc[k] = ^(tail_data & TAIL_MASK[k]);
  end

  assign o_crc = tail_base_r ^ tail_crc;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fec_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_beat_idx == '0 |-> i_fec inside {FEC_OFF, FEC_P8, FEC_P16});
  a_idx_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_beat_idx));
`endif

endmodule
