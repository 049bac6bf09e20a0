// Receive CRC-32 of the raw flit at line rate, one cycle after the last beat.
module kd_crc_rx
  import kd_pkg::*;
  import kd_fec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  kd_beat_t                  i_beat,
    input  logic     [BEAT_IDX_W-1:0] i_beat_idx,
    input  kd_fec_e                   i_fec,       // sampled with beat 0
    output logic                      o_valid,
    output logic     [     CRC_W-1:0] o_crc_calc,  // zlib CRC of the raw span
    output logic     [     CRC_W-1:0] o_crc_rcvd,  // raw word 63 - t
    output kd_fec_e                   o_fec
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam int unsigned WORD_SEL_W = $clog2(BEAT_WORDS);

  kd_fec_e fec_r;
  logic [CRC_W-1:0] crc;
  logic [WORD_SEL_W-1:0] crc_word_sel;
  logic last_beat;

  logic out_valid_r;
  logic [CRC_W-1:0] out_calc_r;
  logic [CRC_W-1:0] out_rcvd_r;
  kd_fec_e out_fec_r;

  // FLIT MODE
  assign last_beat = i_valid && (i_beat_idx == LAST_BEAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fec_r <= FEC_OFF;
    end else if (i_valid && i_beat_idx == '0) begin
      fec_r <= i_fec;
    end
  end

  // CRC OVER THE SPAN
  kd_crc32_beat u_crc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_beat    (i_beat),
      .i_beat_idx(i_beat_idx),
      .i_fec     (i_fec),
      .o_crc     (crc)
  );

  assign crc_word_sel = WORD_SEL_W'(BEAT_WORDS - 1 - 32'(fec_t(fec_r)));

  // RESULT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= last_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_beat) begin
      out_calc_r <= crc;
      out_rcvd_r <= i_beat[32*crc_word_sel+:32];
      out_fec_r  <= fec_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_crc_calc = out_calc_r;
  assign o_crc_rcvd = out_rcvd_r;
  assign o_fec = out_fec_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fec_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_beat_idx == '0 |-> i_fec inside {FEC_OFF, FEC_P8, FEC_P16});
  a_one_result_per_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_beat |=> o_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !last_beat |=> !o_valid);
`endif

endmodule
