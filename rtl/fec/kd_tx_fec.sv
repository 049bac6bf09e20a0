// Transmit CRC-32 and RS parity insertion, one cycle from beat in to beat out.
module kd_tx_fec
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_fec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_beat_valid,
    input  kd_beat_t                  i_beat,
    input  logic     [BEAT_IDX_W-1:0] i_beat_idx,
    input  kd_fec_e                   i_fec,         // sampled with beat 0
    output logic                      o_beat_valid,
    output kd_beat_t                  o_beat,
    output logic     [BEAT_IDX_W-1:0] o_beat_idx,
    output kd_fec_e                   o_fec
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam int unsigned WORD_SEL_W = $clog2(BEAT_WORDS);

  kd_fec_e fec_r;
  kd_fec_e flit_fec;
  logic [CRC_W-1:0] crc;
  gf_t [RS_LANE-1:0] symbols_a;
  gf_t [RS_LANE-1:0] symbols_b;
  gf_t [RS_PAR_MAX-1:0] parity_a;
  gf_t [RS_PAR_MAX-1:0] parity_b;
  logic [WORD_SEL_W-1:0] crc_word_sel;
  kd_beat_t beat_out;

  logic out_valid_r;
  kd_beat_t out_beat_r;
  logic [BEAT_IDX_W-1:0] out_idx_r;
  kd_fec_e out_fec_r;

  // FLIT MODE
  assign flit_fec = (i_beat_idx == '0) ? i_fec : fec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fec_r <= FEC_OFF;
    end else if (i_beat_valid && i_beat_idx == '0) begin
      fec_r <= i_fec;
    end
  end

  // CRC
  kd_crc32_beat u_crc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_beat_valid),
      .i_beat    (i_beat),
      .i_beat_idx(i_beat_idx),
      .i_fec     (i_fec),
      .o_crc     (crc)
  );

  // CODEWORDS A AND B
  always_comb begin
    for (int j = 0; j < RS_LANE; j++) begin
      symbols_a[j] = i_beat[16*j+:8];
      symbols_b[j] = i_beat[16*j+8+:8];
    end
  end

  kd_rs_enc u_rs_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_beat_valid),
      .i_beat_idx   (i_beat_idx),
      .i_fec        (i_fec),
      .i_symbols    (symbols_a),
      .i_crc_symbols({crc[23:16], crc[7:0]}),
      .o_parity     (parity_a)
  );

  kd_rs_enc u_rs_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_beat_valid),
      .i_beat_idx   (i_beat_idx),
      .i_fec        (i_fec),
      .i_symbols    (symbols_b),
      .i_crc_symbols({crc[31:24], crc[15:8]}),
      .o_parity     (parity_b)
  );

  // INSERTION
  // Parity degree i of codeword A lands in beat byte 62 - 2i, of B in 63 - 2i.
  assign crc_word_sel = WORD_SEL_W'(BEAT_WORDS - 1 - 32'(fec_t(fec_r)));

  always_comb begin
    beat_out = i_beat;
    if (i_beat_idx == LAST_BEAT) begin
      beat_out[32*crc_word_sel+:32] = crc;
      for (int i = 0; i < RS_PAR_MAX; i++) begin
        if (i < 2 * int'(fec_t(fec_r))) begin
          beat_out[8*(BEAT_BYTES-2-2*i)+:8] = parity_a[i];
          beat_out[8*(BEAT_BYTES-1-2*i)+:8] = parity_b[i];
        end
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      out_beat_r <= beat_out;
      out_idx_r  <= i_beat_idx;
      out_fec_r  <= flit_fec;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat = out_beat_r;
  assign o_beat_idx = out_idx_r;
  assign o_fec = out_fec_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BEAT_IDX_W-1:0] expect_idx_r;
  logic in_flit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flit_r <= 1'b0;
      expect_idx_r <= '0;
    end else if (i_beat_valid) begin
      in_flit_r <= (i_beat_idx != LAST_BEAT);
      expect_idx_r <= i_beat_idx + 1'b1;
    end
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && i_beat_idx != '0 |-> in_flit_r && i_beat_idx == expect_idx_r);
  a_fec_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && i_beat_idx == '0 |-> i_fec inside {FEC_OFF, FEC_P8, FEC_P16});
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |=> o_beat_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_beat_valid |=> !o_beat_valid);
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid |-> !$isunknown(o_beat));
`endif

endmodule
