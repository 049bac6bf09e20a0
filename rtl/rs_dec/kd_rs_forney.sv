// Forney error values for the compacted roots, and the codeword verdict.
module kd_rs_forney
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  logic                                         i_half,
    input  rs_tag_t                                      i_tag,
    input  logic        [RS_T_MAX-1:0]                   i_slot_valid,
    input  rs_pos_t     [RS_T_MAX-1:0]                   i_slot_pos,
    input  logic        [RS_T_MAX-1:0][RS_OM_N-1:1][7:0] i_slot_pow,
    input  logic        [RS_T_MAX-1:0][        7:0]      i_slot_factor,
    input  rs_lam_t                                      i_lambda,
    input  rs_om_t                                       i_omega,
    input  logic        [  RS_CNT_W:0]                   i_roots,
    input  logic                                         i_len_ok,
    input  logic        [RS_CNT_W-1:0]                   i_len,
    output logic                                         o_valid,          // one per codeword
    output rs_tag_t                                      o_tag,
    output logic                                         o_uncorrectable,
    output rs_cw_errs_t                                  o_errs
);

  // EVALUATOR AND DERIVATIVE AT EACH ROOT
  // The odd part of the locator at x = 1/X is x times its derivative there.
  logic [RS_T_MAX-1:0][7:0] om_val;
  logic [RS_T_MAX-1:0][7:0] odd_val;

  always_comb begin
    for (int k = 0; k < RS_T_MAX; k++) begin
      om_val[k]  = i_omega[0];
      odd_val[k] = 8'h00;
      for (int j = 1; j < RS_OM_N; j++) begin
        om_val[k] = om_val[k] ^ gf_mul(i_omega[j], i_slot_pow[k][j]);
        if (j % 2 == 1) odd_val[k] = odd_val[k] ^ gf_mul(i_lambda[j], i_slot_pow[k][j]);
      end
    end
  end

  // VALUES
  // The inverse of the odd part runs beside the product of the evaluator and the factor.
  rs_cw_errs_t half_errs;
  logic fail;

  always_comb begin
    for (int k = 0; k < RS_T_MAX; k++) begin
      half_errs[k].valid = i_slot_valid[k];
      half_errs[k].pos   = i_slot_pos[k];
      half_errs[k].value = gf_mul(gf_inv(odd_val[k]), gf_mul(om_val[k], i_slot_factor[k]));
    end
  end

  // Correctable when the register length is at most t and equals the number of roots among the
  // 128 valid positions
  assign fail = i_tag.active && !(i_len_ok && (i_roots == {1'b0, i_len}));

  // RESULT
  logic        r_valid_r;
  rs_tag_t     r_tag_r;
  logic        r_fail_r;
  rs_cw_errs_t r_errs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_valid && i_half;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      r_tag_r  <= i_tag;
      r_fail_r <= fail;
      for (int k = 0; k < RS_T_MAX; k++) begin
        if (!i_half) begin
          r_errs_r[k] <= half_errs[k];
        end else if (i_slot_valid[k]) begin
          r_errs_r[k] <= half_errs[k];
        end
      end
    end
  end

  assign o_valid = r_valid_r;
  assign o_tag = r_tag_r;
  assign o_uncorrectable = r_fail_r;
  assign o_errs = r_errs_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_halves_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_half |=> i_valid && i_half);
  for (genvar k = 0; k < RS_T_MAX; k++) begin : g_assert
    // A simple root never has a zero derivative
    a_simple_root :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_half && !fail && i_slot_valid[k] |-> odd_val[k] != 8'h00);
    a_slot_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_half && i_slot_valid[k] |-> !r_errs_r[k].valid);
  end
`endif

endmodule
