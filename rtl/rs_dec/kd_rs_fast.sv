// Direct solution of zero, one or two symbol errors in one codeword, confirmed against every syndrome.
module kd_rs_fast
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  rs_syn_t     i_syn,
    input  logic        i_t8,
    output logic        o_valid,   // three cycles after i_valid, from registers
    output logic        o_solved,  // the errors below are the whole pattern
    output rs_cw_errs_t o_errs
);

  // STAGE A: KEY PRODUCTS
  logic a_valid_r;
  logic a_t8_r;
  logic a_zero_r;
  logic a_one_chk_r;
  gf_t a_det_r;
  gf_t a_n1_r;
  gf_t a_n2_r;
  rs_syn_t a_syn_r;
  logic [7:0] a_log_s1_r;
  logic [7:0] a_log_s2_r;

  logic syn_zero;
  logic one_chk;
  int unsigned nsyn;

  always_comb begin
    nsyn = i_t8 ? 16 : 8;
    syn_zero = 1'b1;
    one_chk = 1'b1;
    for (int j = 1; j <= RS_NSYN; j++) begin
      if (j <= nsyn && i_syn[j-1] != 8'h00) syn_zero = 1'b0;
    end
    // S1 S(j+1) = S2 S(j): every syndrome follows from S1 by one locator root
    for (int j = 2; j < RS_NSYN; j++) begin
      if (j < nsyn && gf_mul(i_syn[0], i_syn[j]) != gf_mul(i_syn[1], i_syn[j-1])) one_chk = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_t8_r <= i_t8;
      a_zero_r <= syn_zero;
      a_one_chk_r <= one_chk && (i_syn[0] != 8'h00) && (i_syn[1] != 8'h00);
      a_det_r <= gf_mul(i_syn[0], i_syn[2]) ^ gf_mul(i_syn[1], i_syn[1]);
      a_n1_r <= gf_mul(i_syn[0], i_syn[3]) ^ gf_mul(i_syn[1], i_syn[2]);
      a_n2_r <= gf_mul(i_syn[1], i_syn[3]) ^ gf_mul(i_syn[2], i_syn[2]);
      a_syn_r <= i_syn;
      a_log_s1_r <= gf_log(i_syn[0]);
      a_log_s2_r <= gf_log(i_syn[1]);
    end
  end

  // STAGE B: TWO-ERROR CHECK AND LOGS
  logic b_valid_r;
  logic b_zero_r;
  logic b_one_ok_r;
  logic b_two_chk_r;
  logic b_s1_nz_r;
  logic b_det_nz_r;
  logic b_n1_nz_r;
  logic b_n2_nz_r;
  logic b_m_nz_r;
  logic [7:0] b_log_s1_r;
  logic [7:0] b_log_det_r;
  logic [7:0] b_log_n1_r;
  logic [7:0] b_log_n2_r;
  logic [7:0] b_log_m_r;
  logic [7:0] b_one_pos_r;
  logic [7:0] b_one_log_val_r;

  logic two_chk;
  gf_t m_val;

  always_comb begin
    two_chk = 1'b1;
    // det S(j+2) + N1 S(j+1) + N2 S(j) = 0 for the syndromes not used to find the locator
    for (int j = 3; j + 2 <= RS_NSYN; j++) begin
      if ((j + 2 <= (a_t8_r ? 16 : 8)) && ((gf_mul(
              a_det_r, a_syn_r[j+1]
          ) ^ gf_mul(
              a_n1_r, a_syn_r[j]
          ) ^ gf_mul(
              a_n2_r, a_syn_r[j-1]
          )) != 8'h00)) begin
        two_chk = 1'b0;
      end
    end
    m_val = gf_mul(a_syn_r[0], a_n1_r) ^ gf_mul(a_syn_r[1], a_det_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_zero_r <= a_zero_r;
      b_one_ok_r <= a_one_chk_r;
      b_two_chk_r <= two_chk;
      b_s1_nz_r <= (a_syn_r[0] != 8'h00);
      b_det_nz_r <= (a_det_r != 8'h00);
      b_n1_nz_r <= (a_n1_r != 8'h00);
      b_n2_nz_r <= (a_n2_r != 8'h00);
      b_m_nz_r <= (m_val != 8'h00);
      b_log_s1_r <= a_log_s1_r;
      b_log_det_r <= gf_log(a_det_r);
      b_log_n1_r <= gf_log(a_n1_r);
      b_log_n2_r <= gf_log(a_n2_r);
      b_log_m_r <= gf_log(m_val);
      b_one_pos_r <= log_sub(a_log_s2_r, a_log_s1_r);
      b_one_log_val_r <= log_sub(log_dbl(a_log_s1_r), a_log_s2_r);
    end
  end

  // STAGE C: QUADRATIC ROOTS
  // sigma1 = N1/det, c = sigma2/sigma1^2, roots X = sigma1 y with y^2 + y = c, and
  // Y = S1/sigma1 + K/(sigma1 X) with K = S1 sigma1 + S2 = M/det.
  logic c_valid_r;
  logic c_zero_r;
  logic c_one_ok_r;
  logic c_two_ok_r;
  logic c_s1_nz_r;
  logic c_m_nz_r;
  logic [7:0] c_log_sigma_r;
  logic [7:0] c_log_y1_r;
  logic [7:0] c_log_y2_r;
  logic [7:0] c_log_k_r;
  logic [7:0] c_log_v0_r;
  logic [7:0] c_one_pos_r;
  gf_t c_one_val_r;

  logic [7:0] log_c;

  assign log_c = log_add(log_sub(b_log_n2_r, log_dbl(b_log_n1_r)), b_log_det_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_zero_r <= b_zero_r;
      c_one_ok_r <= b_one_ok_r;
      c_two_ok_r <= !b_one_ok_r && b_two_chk_r && b_det_nz_r && b_n1_nz_r && b_n2_nz_r &&
          GF_QUAD_OK[log_c];
      c_s1_nz_r <= b_s1_nz_r;
      c_m_nz_r <= b_m_nz_r;
      c_log_sigma_r <= log_sub(b_log_n1_r, b_log_det_r);
      c_log_y1_r <= GF_QUAD_Y1[log_c];
      c_log_y2_r <= GF_QUAD_Y2[log_c];
      c_log_k_r <= log_add(log_sub(b_log_m_r, log_dbl(b_log_n1_r)), b_log_det_r);
      c_log_v0_r <= log_add(log_sub(b_log_s1_r, b_log_n1_r), b_log_det_r);
      c_one_pos_r <= log_norm(b_one_pos_r);
      c_one_val_r <= gf_exp(b_one_log_val_r);
    end
  end

  // STAGE D: POSITIONS AND VALUES
  logic [7:0] pos1;
  logic [7:0] pos2;
  gf_t val1;
  gf_t val2;
  gf_t val_common;
  logic one_solved;
  logic two_solved;

  always_comb begin
    pos1 = log_norm(log_add(c_log_sigma_r, c_log_y1_r));
    pos2 = log_norm(log_add(c_log_sigma_r, c_log_y2_r));
    val_common = c_s1_nz_r ? gf_exp(c_log_v0_r) : 8'h00;
    val1 = val_common ^ (c_m_nz_r ? gf_exp(log_sub(c_log_k_r, c_log_y1_r)) : 8'h00);
    val2 = val_common ^ (c_m_nz_r ? gf_exp(log_sub(c_log_k_r, c_log_y2_r)) : 8'h00);
    one_solved = c_one_ok_r && !c_one_pos_r[7];
    two_solved = c_two_ok_r && !pos1[7] && !pos2[7];
  end

  always_comb begin
    o_errs = '0;
    if (one_solved) begin
      o_errs[0] = '{valid: 1'b1, pos: c_one_pos_r[6:0], value: c_one_val_r};
    end else if (two_solved) begin
      o_errs[0] = '{valid: 1'b1, pos: pos1[6:0], value: val1};
      o_errs[1] = '{valid: 1'b1, pos: pos2[6:0], value: val2};
    end
  end

  assign o_valid  = c_valid_r;
  assign o_solved = c_zero_r || one_solved || two_solved;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_excludes_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> !(c_zero_r && c_one_ok_r));
  a_two_roots_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && two_solved |-> pos1 != pos2);
  a_values_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && two_solved |-> val1 != 8'h00 && val2 != 8'h00);
`endif

endmodule
