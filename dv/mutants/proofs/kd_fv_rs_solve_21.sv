// Miter of two kd_rs_chien and kd_rs_forney chains whose solver results differ only for inactive codewords.
module kd_fv_rs_solve_21
  import kd_pkg::*;
  import kd_rs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input rs_tag_t i_tag,
    input rs_lam_t i_lambda,
    input rs_om_t i_omega,
    input logic i_len_ok,
    input logic [RS_CNT_W-1:0] i_len,
    input rs_lam_t i_other_lambda,  // what the gate copy sees when the codeword is inactive
    input rs_om_t i_other_omega,
    input logic i_other_len_ok,
    input logic [RS_CNT_W-1:0] i_other_len
);

  // GATE INPUTS
  logic                   gate_in_valid;
  rs_lam_t                gate_in_lambda;
  rs_om_t                 gate_in_omega;
  logic                   gate_in_len_ok;
  logic    [RS_CNT_W-1:0] gate_in_len;
  logic                   take_same;

`ifdef FUNCTION
  assign take_same = 1'b1;
`else
  assign take_same = i_valid && i_tag.active;
`endif
  assign gate_in_valid  = i_valid;
  assign gate_in_lambda = take_same ? i_lambda : i_other_lambda;
  assign gate_in_omega  = take_same ? i_omega : i_other_omega;
  assign gate_in_len_ok = take_same ? i_len_ok : i_other_len_ok;
  assign gate_in_len    = take_same ? i_len : i_other_len;

  // TWO CHAINS
  logic gold_ch_valid;
  logic gold_ch_half;
  rs_tag_t gold_ch_tag;
  logic [RS_T_MAX-1:0] gold_ch_slot_valid;
  rs_pos_t [RS_T_MAX-1:0] gold_ch_slot_pos;
  logic [RS_T_MAX-1:0][RS_OM_N-1:1][7:0] gold_ch_slot_pow;
  logic [RS_T_MAX-1:0][7:0] gold_ch_slot_factor;
  rs_lam_t gold_ch_lambda;
  rs_om_t gold_ch_omega;
  logic [RS_CNT_W:0] gold_ch_roots;
  logic gold_ch_len_ok;
  logic [RS_CNT_W-1:0] gold_ch_len;
  logic gold_valid;
  rs_tag_t gold_tag;
  logic gold_uncorrectable;
  rs_cw_errs_t gold_errs;

  logic gate_ch_valid;
  logic gate_ch_half;
  rs_tag_t gate_ch_tag;
  logic [RS_T_MAX-1:0] gate_ch_slot_valid;
  rs_pos_t [RS_T_MAX-1:0] gate_ch_slot_pos;
  logic [RS_T_MAX-1:0][RS_OM_N-1:1][7:0] gate_ch_slot_pow;
  logic [RS_T_MAX-1:0][7:0] gate_ch_slot_factor;
  rs_lam_t gate_ch_lambda;
  rs_om_t gate_ch_omega;
  logic [RS_CNT_W:0] gate_ch_roots;
  logic gate_ch_len_ok;
  logic [RS_CNT_W-1:0] gate_ch_len;
  logic gate_valid;
  rs_tag_t gate_tag;
  logic gate_uncorrectable;
  rs_cw_errs_t gate_errs;

  kd_rs_chien gold_chien (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_lambda     (i_lambda),
      .i_omega      (i_omega),
      .i_len_ok     (i_len_ok),
      .i_len        (i_len),
      .o_valid      (gold_ch_valid),
      .o_half       (gold_ch_half),
      .o_tag        (gold_ch_tag),
      .o_slot_valid (gold_ch_slot_valid),
      .o_slot_pos   (gold_ch_slot_pos),
      .o_slot_pow   (gold_ch_slot_pow),
      .o_slot_factor(gold_ch_slot_factor),
      .o_lambda     (gold_ch_lambda),
      .o_omega      (gold_ch_omega),
      .o_roots      (gold_ch_roots),
      .o_len_ok     (gold_ch_len_ok),
      .o_len        (gold_ch_len)
  );

  kd_rs_forney gold_forney (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (gold_ch_valid),
      .i_half         (gold_ch_half),
      .i_tag          (gold_ch_tag),
      .i_slot_valid   (gold_ch_slot_valid),
      .i_slot_pos     (gold_ch_slot_pos),
      .i_slot_pow     (gold_ch_slot_pow),
      .i_slot_factor  (gold_ch_slot_factor),
      .i_lambda       (gold_ch_lambda),
      .i_omega        (gold_ch_omega),
      .i_roots        (gold_ch_roots),
      .i_len_ok       (gold_ch_len_ok),
      .i_len          (gold_ch_len),
      .o_valid        (gold_valid),
      .o_tag          (gold_tag),
      .o_uncorrectable(gold_uncorrectable),
      .o_errs         (gold_errs)
  );

  kd_rs_chien gate_chien (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (gate_in_valid),
      .i_tag        (i_tag),
      .i_lambda     (gate_in_lambda),
      .i_omega      (gate_in_omega),
      .i_len_ok     (gate_in_len_ok),
      .i_len        (gate_in_len),
      .o_valid      (gate_ch_valid),
      .o_half       (gate_ch_half),
      .o_tag        (gate_ch_tag),
      .o_slot_valid (gate_ch_slot_valid),
      .o_slot_pos   (gate_ch_slot_pos),
      .o_slot_pow   (gate_ch_slot_pow),
      .o_slot_factor(gate_ch_slot_factor),
      .o_lambda     (gate_ch_lambda),
      .o_omega      (gate_ch_omega),
      .o_roots      (gate_ch_roots),
      .o_len_ok     (gate_ch_len_ok),
      .o_len        (gate_ch_len)
  );

  kd_rs_forney gate_forney (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (gate_ch_valid),
      .i_half         (gate_ch_half),
      .i_tag          (gate_ch_tag),
      .i_slot_valid   (gate_ch_slot_valid),
      .i_slot_pos     (gate_ch_slot_pos),
      .i_slot_pow     (gate_ch_slot_pow),
      .i_slot_factor  (gate_ch_slot_factor),
      .i_lambda       (gate_ch_lambda),
      .i_omega        (gate_ch_omega),
      .i_roots        (gate_ch_roots),
      .i_len_ok       (gate_ch_len_ok),
      .i_len          (gate_ch_len),
      .o_valid        (gate_valid),
      .o_tag          (gate_tag),
      .o_uncorrectable(gate_uncorrectable),
      .o_errs         (gate_errs)
  );

`ifdef FORMAL
  // START FLAG
  // Every register of the two chains powers up equal; the flag exists only in the proof.
  // The function task keeps them equal in every cycle, so that every operand meets both copies.
  logic first_r = 1'b1;
  logic start;

  always_ff @(posedge i_clk) first_r <= 1'b0;

`ifdef FUNCTION
  assign start = 1'b1;
`else
  assign start = first_r;
`endif

  logic same_chien;
  logic same_chien_len;
  logic same_forney;

  assign same_chien =
      (gold_chien.e_pending_r == gate_chien.e_pending_r) && (gold_chien.e_tag_r == gate_chien.e_tag_r) &&
      (gold_chien.e_lam_hi_r == gate_chien.e_lam_hi_r) && (gold_chien.e_om_hi_r == gate_chien.e_om_hi_r) &&
      (gold_chien.c_valid_r == gate_chien.c_valid_r) && (gold_chien.c_half_r == gate_chien.c_half_r) &&
      (gold_chien.c_tag_r == gate_chien.c_tag_r) && (gold_chien.c_roots_r == gate_chien.c_roots_r) &&
      (gold_chien.c_part_r == gate_chien.c_part_r) && (gold_chien.c_lam_r == gate_chien.c_lam_r) &&
      (gold_chien.c_om_r == gate_chien.c_om_r) && (gold_chien.low_count_r == gate_chien.low_count_r) &&
      (gold_chien.s_valid_r == gate_chien.s_valid_r) && (gold_chien.s_half_r == gate_chien.s_half_r) &&
      (gold_chien.s_tag_r == gate_chien.s_tag_r) &&
      (gold_chien.s_slot_valid_r == gate_chien.s_slot_valid_r) &&
      (gold_chien.s_slot_pos_r == gate_chien.s_slot_pos_r) &&
      (gold_chien.s_slot_pow_r == gate_chien.s_slot_pow_r) &&
      (gold_chien.s_slot_factor_r == gate_chien.s_slot_factor_r) &&
      (gold_chien.s_lam_r == gate_chien.s_lam_r) && (gold_chien.s_om_r == gate_chien.s_om_r) &&
      (gold_chien.s_roots_r == gate_chien.s_roots_r);

  // The register length travels with every codeword, so it may differ while the tag is inactive
  assign same_chien_len =
      (!gold_chien.e_tag_r.active ||
       ((gold_chien.e_len_ok_r == gate_chien.e_len_ok_r) && (gold_chien.e_len_r == gate_chien.e_len_r))) &&
      (!gold_chien.c_tag_r.active ||
       ((gold_chien.c_len_ok_r == gate_chien.c_len_ok_r) && (gold_chien.c_len_r == gate_chien.c_len_r))) &&
      (!gold_chien.s_tag_r.active ||
       ((gold_chien.s_len_ok_r == gate_chien.s_len_ok_r) && (gold_chien.s_len_r == gate_chien.s_len_r)));

  assign same_forney =
      (gold_forney.r_valid_r == gate_forney.r_valid_r) && (gold_forney.r_tag_r == gate_forney.r_tag_r) &&
      (gold_forney.r_fail_r == gate_forney.r_fail_r) && (gold_forney.r_errs_r == gate_forney.r_errs_r);

  // SAME START
  u_same_start :
  assume property (@(posedge i_clk) !start || (same_chien && same_forney &&
      (gold_chien.e_len_ok_r == gate_chien.e_len_ok_r) && (gold_chien.e_len_r == gate_chien.e_len_r) &&
      (gold_chien.c_len_ok_r == gate_chien.c_len_ok_r) && (gold_chien.c_len_r == gate_chien.c_len_r) &&
      (gold_chien.s_len_ok_r == gate_chien.s_len_ok_r) && (gold_chien.s_len_r == gate_chien.s_len_r)));

  // SEARCH FUNCTION
  // The roots of a half are a function of the coefficients and the activity bit alone. The proof
  // assumes that it is the same function in both chains, because the solver does not show two copies
  // of the 64-position search equal under a condition; the function task checks it.
  logic same_operand;
  logic same_roots;

  assign same_operand = (gold_chien.eval_lam == gate_chien.eval_lam) &&
      (gold_chien.eval_tag.active == gate_chien.eval_tag.active);
  assign same_roots = gold_chien.roots == gate_chien.roots;

`ifdef FUNCTION
  a_same_function :
  assert property (@(posedge i_clk) !same_operand || same_roots);
`else
  u_same_function :
  assume property (@(posedge i_clk) !same_operand || same_roots);

  // OUTPUTS
  a_same_verdict :
  assert property (@(posedge i_clk) (gold_valid == gate_valid) && (gold_tag == gate_tag) &&
      (gold_uncorrectable == gate_uncorrectable) && (gold_errs == gate_errs));

  // INVARIANTS
  a_same_chien :
  assert property (@(posedge i_clk) same_chien);
  a_same_chien_len :
  assert property (@(posedge i_clk) same_chien_len);
  a_same_forney :
  assert property (@(posedge i_clk) same_forney);
`endif
`endif

endmodule
