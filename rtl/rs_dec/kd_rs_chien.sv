// Chien search over the 128 valid positions in two halves, and root compaction into eight slots.
module kd_rs_chien
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,  // at most every other cycle
    input rs_tag_t i_tag,
    input rs_lam_t i_lambda,
    input rs_om_t i_omega,
    input logic i_len_ok,
    input logic [RS_CNT_W-1:0] i_len,
    output logic o_valid,  // one half per cycle, half 0 first
    output logic o_half,
    output rs_tag_t o_tag,
    output logic [RS_T_MAX-1:0] o_slot_valid,  // slot found in this half
    output rs_pos_t [RS_T_MAX-1:0] o_slot_pos,
    output logic [RS_T_MAX-1:0][RS_OM_N-1:1][7:0] o_slot_pow,  // alpha^(-j q) for j = 1 .. 7
    output logic [RS_T_MAX-1:0][7:0] o_slot_factor,  // alpha^(-(2t+1) p)
    output rs_lam_t o_lambda,  // coefficients scaled for this half
    output rs_om_t o_omega,
    output logic [RS_CNT_W:0] o_roots,  // roots so far, saturates at 9
    output logic o_len_ok,
    output logic [RS_CNT_W-1:0] o_len
);

  localparam int unsigned THERM_W = RS_T_MAX + 1;  // counts 1 .. 9 as a thermometer code

  typedef logic [THERM_W-1:0] therm_t;  // bit m-1 set when the count is at least m

  // Half h evaluates position 64h + q with coefficients scaled by alpha^(-64 h j)
  function automatic rs_lam_t scale_lambda(rs_lam_t lam);
    rs_lam_t res;
    for (int j = 0; j < RS_LAM_N; j++) res[j] = gf_mul_apow(lam[j], (255 * 8 - RS_HALF * j) % 255);
    return res;
  endfunction

  function automatic rs_om_t scale_omega(rs_om_t om);
    rs_om_t res;
    for (int j = 0; j < RS_OM_N; j++) res[j] = gf_mul_apow(om[j], (255 * 8 - RS_HALF * j) % 255);
    return res;
  endfunction

  function automatic therm_t therm_add(therm_t a, therm_t b);
    therm_t res;
    logic [THERM_W:0] ax;
    logic [THERM_W:0] bx;
    ax = {a, 1'b1};
    bx = {b, 1'b1};
    for (int m = 1; m <= THERM_W; m++) begin
      res[m-1] = 1'b0;
      for (int i = 0; i <= m; i++) res[m-1] = res[m-1] | (ax[i] & bx[m-i]);
    end
    return res;
  endfunction

  function automatic logic [RS_CNT_W:0] therm_value(therm_t a);
    logic [RS_CNT_W:0] res;
    res = '0;
    for (int m = 0; m < THERM_W; m++) res = res + (RS_CNT_W + 1)'(a[m]);
    return res;
  endfunction

  // HALF 1 COEFFICIENTS
  logic e_pending_r;  // half 1 of the codeword is evaluated in this cycle
  rs_tag_t e_tag_r;
  logic e_len_ok_r;
  logic [RS_CNT_W-1:0] e_len_r;
  rs_lam_t e_lam_hi_r;
  rs_om_t e_om_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_pending_r <= 1'b0;
    end else begin
      e_pending_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      e_tag_r <= i_tag;
      e_len_ok_r <= i_len_ok;
      e_len_r <= i_len;
    end
    if (i_valid && i_tag.active) begin
      e_lam_hi_r <= scale_lambda(i_lambda);
      e_om_hi_r  <= scale_omega(i_omega);
    end
  end

  // EVALUATION
  // Half 0 is evaluated straight from the solver output, half 1 in the next cycle.
  logic eval_valid;
  logic eval_half;
  rs_tag_t eval_tag;
  logic eval_len_ok;
  logic [RS_CNT_W-1:0] eval_len;
  rs_lam_t eval_lam;
  rs_om_t eval_om;
  logic [RS_HALF-1:0] roots;

  assign eval_valid = i_valid || e_pending_r;
  assign eval_half = e_pending_r;
  assign eval_tag = e_pending_r ? e_tag_r : i_tag;
  assign eval_len_ok = e_pending_r ? e_len_ok_r : i_len_ok;
  assign eval_len = e_pending_r ? e_len_r : i_len;
  assign eval_lam = e_pending_r ? e_lam_hi_r : i_lambda;
  assign eval_om = e_pending_r ? e_om_hi_r : i_omega;

  for (genvar q = 0; q < RS_HALF; q++) begin : g_eval
    gf_t sum;
    always_comb begin
      sum = eval_lam[0];
      for (int j = 1; j < RS_LAM_N; j++)
      sum = sum ^ gf_mul_apow(eval_lam[j], (255 * 8 - q * j) % 255);
    end
    assign roots[q] = eval_tag.active && (sum == 8'h00);
  end

  // RANK SCAN
  // Kogge-Stone prefix count of the roots over two cycles: distances 1 to 4 in the evaluation
  // cycle, 8 to 32 after the register. The count of half 0 is added last, so that slots continue
  // across the halves.
  localparam int unsigned SCAN_LEVELS = $clog2(RS_HALF);
  localparam int unsigned SCAN_SPLIT = SCAN_LEVELS / 2;

  therm_t [SCAN_SPLIT:0][RS_HALF-1:0] low_level;
  therm_t [SCAN_LEVELS:SCAN_SPLIT][RS_HALF-1:0] level;

  for (genvar q = 0; q < RS_HALF; q++) begin : g_scan_in
    assign low_level[0][q] = {{(THERM_W - 1) {1'b0}}, roots[q]};
  end

  for (genvar l = 0; l < SCAN_SPLIT; l++) begin : g_scan_low
    for (genvar q = 0; q < RS_HALF; q++) begin : g_elem
      if (q >= (1 << l)) begin : g_add
        assign low_level[l+1][q] = therm_add(low_level[l][q-(1<<l)], low_level[l][q]);
      end else begin : g_pass
        assign low_level[l+1][q] = low_level[l][q];
      end
    end
  end

  logic c_valid_r;
  logic c_half_r;
  rs_tag_t c_tag_r;
  logic c_len_ok_r;
  logic [RS_CNT_W-1:0] c_len_r;
  logic [RS_HALF-1:0] c_roots_r;
  therm_t [RS_HALF-1:0] c_part_r;
  rs_lam_t c_lam_r;
  rs_om_t c_om_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_half_r  <= 1'b0;
    end else begin
      c_valid_r <= eval_valid;
      c_half_r  <= eval_half;
    end
  end

  always_ff @(posedge i_clk) begin
    if (eval_valid) begin
      c_tag_r <= eval_tag;
      c_len_ok_r <= eval_len_ok;
      c_len_r <= eval_len;
      c_roots_r <= roots;
      c_part_r <= low_level[SCAN_SPLIT];
    end
    if (eval_valid && eval_tag.active) begin
      c_lam_r <= eval_lam;
      c_om_r  <= eval_om;
    end
  end

  for (genvar q = 0; q < RS_HALF; q++) begin : g_scan_mid
    assign level[SCAN_SPLIT][q] = c_part_r[q];
  end

  for (genvar l = SCAN_SPLIT; l < SCAN_LEVELS; l++) begin : g_scan_high
    for (genvar q = 0; q < RS_HALF; q++) begin : g_elem
      if (q >= (1 << l)) begin : g_add
        assign level[l+1][q] = therm_add(level[l][q-(1<<l)], level[l][q]);
      end else begin : g_pass
        assign level[l+1][q] = level[l][q];
      end
    end
  end

  // COMPACTION
  therm_t low_count_r;
  therm_t offset;
  therm_t [RS_HALF-1:0] rank;  // roots before position q, half 0 included
  logic [RS_T_MAX-1:0][RS_HALF-1:0] pick;

  assign offset  = c_half_r ? low_count_r : '0;
  assign rank[0] = offset;
  for (genvar q = 1; q < RS_HALF; q++) begin : g_rank
    assign rank[q] = therm_add(offset, level[SCAN_LEVELS][q-1]);
  end

  for (genvar k = 0; k < RS_T_MAX; k++) begin : g_pick
    for (genvar q = 0; q < RS_HALF; q++) begin : g_pos
      if (k == 0) begin : g_first
        assign pick[k][q] = c_roots_r[q] && !rank[q][k];
      end else begin : g_next
        assign pick[k][q] = c_roots_r[q] && rank[q][k-1] && !rank[q][k];
      end
    end
  end

  // Constants of the picked position, gathered by OR over a one-hot selection
  logic [RS_T_MAX-1:0] slot_valid;
  rs_pos_t [RS_T_MAX-1:0] slot_pos;
  logic [RS_T_MAX-1:0][RS_OM_N-1:1][7:0] slot_pow;
  logic [RS_T_MAX-1:0][7:0] slot_factor;

  function automatic gf_t pick_pow(logic [RS_HALF-1:0] sel, int unsigned j);
    gf_t res;
    res = '0;
    for (int unsigned q = 0; q < RS_HALF; q++) begin
      if (sel[q]) res = res | gf_apow(255 * 8 - q * j);
    end
    return res;
  endfunction

  // Forney factor alpha^(-(2t+1) p) for position p = 64 half + q. The four values of each position (t = 4 or
  // 8, half 0 or 1) are constants of q; the signals only select among them.
  function automatic gf_t pick_factor(logic [RS_HALF-1:0] sel, logic t8, logic half);
    gf_t res;
    gf_t f_t4_h0;
    gf_t f_t4_h1;
    gf_t f_t8_h0;
    gf_t f_t8_h1;
    res = '0;
    for (int unsigned q = 0; q < RS_HALF; q++) begin
      f_t4_h0 = gf_apow(255 * 17 - ((9 * q) % 255));
      f_t4_h1 = gf_apow(255 * 17 - ((9 * (RS_HALF + q)) % 255));
      f_t8_h0 = gf_apow(255 * 17 - ((17 * q) % 255));
      f_t8_h1 = gf_apow(255 * 17 - ((17 * (RS_HALF + q)) % 255));
      if (sel[q]) res = res | (t8 ? (half ? f_t8_h1 : f_t8_h0) : (half ? f_t4_h1 : f_t4_h0));
    end
    return res;
  endfunction

  function automatic logic [RS_POS_W-2:0] pick_index(logic [RS_HALF-1:0] sel);
    logic [RS_POS_W-2:0] res;
    res = '0;
    for (int unsigned q = 0; q < RS_HALF; q++) begin
      if (sel[q]) res = res | q[RS_POS_W-2:0];
    end
    return res;
  endfunction

  for (genvar k = 0; k < RS_T_MAX; k++) begin : g_slot
    assign slot_valid[k] = |pick[k];
    assign slot_pos[k] = {c_half_r, pick_index(pick[k])};
    assign slot_factor[k] = pick_factor(pick[k], c_tag_r.t8, c_half_r);
    for (genvar j = 1; j < RS_OM_N; j++) begin : g_pow
      assign slot_pow[k][j] = pick_pow(pick[k], j);
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && !c_half_r) low_count_r <= level[SCAN_LEVELS][RS_HALF-1];
  end

  // SLOT REGISTERS
  logic    s_valid_r;
  logic    s_half_r;
  rs_tag_t s_tag_r;
  logic    s_len_ok_r;
  logic [RS_CNT_W-1:0] s_len_r;
  logic [RS_T_MAX-1:0] s_slot_valid_r;
  rs_pos_t [RS_T_MAX-1:0] s_slot_pos_r;
  logic [RS_T_MAX-1:0][RS_OM_N-1:1][7:0] s_slot_pow_r;
  logic [RS_T_MAX-1:0][7:0] s_slot_factor_r;
  rs_lam_t s_lam_r;
  rs_om_t s_om_r;
  logic [RS_CNT_W:0] s_roots_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
      s_half_r  <= 1'b0;
    end else begin
      s_valid_r <= c_valid_r;
      s_half_r  <= c_half_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      s_tag_r <= c_tag_r;
      s_len_ok_r <= c_len_ok_r;
      s_len_r <= c_len_r;
      s_slot_valid_r <= slot_valid;
      s_roots_r <= therm_value(therm_add(offset, level[SCAN_LEVELS][RS_HALF-1]));
    end
    if (c_valid_r && c_tag_r.active) begin
      s_slot_pos_r <= slot_pos;
      s_slot_pow_r <= slot_pow;
      s_slot_factor_r <= slot_factor;
      s_lam_r <= c_lam_r;
      s_om_r <= c_om_r;
    end
  end

  assign o_valid = s_valid_r;
  assign o_half = s_half_r;
  assign o_tag = s_tag_r;
  assign o_slot_valid = s_slot_valid_r;
  assign o_slot_pos = s_slot_pos_r;
  assign o_slot_pow = s_slot_pow_r;
  assign o_slot_factor = s_slot_factor_r;
  assign o_lambda = s_lam_r;
  assign o_omega = s_om_r;
  assign o_roots = s_roots_r;
  assign o_len_ok = s_len_ok_r;
  assign o_len = s_len_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_input_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid);
  a_chien_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 (o_valid && !o_half));
  a_halves_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid_r && !c_half_r |=> c_valid_r && c_half_r);
  for (genvar k = 0; k < RS_T_MAX; k++) begin : g_assert
    a_pick_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> $onehot0(pick[k]));
  end
  a_inactive_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_valid_r && !s_tag_r.active |-> s_slot_valid_r == '0);
`endif

endmodule
