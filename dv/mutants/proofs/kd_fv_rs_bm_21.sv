// Miter of kd_rs_bm and its copy with mutant 21, driven alike from the same state.
module kd_fv_rs_bm_21
  import kd_pkg::*;
  import kd_rs_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_valid,
    input rs_syn_t                      i_syn,
    input rs_tag_t                      i_tag,
    input logic    [(1<<RX_SLOT_W)-1:0] i_drop
);

  localparam int unsigned STAGES = 4;

  logic                   gold_valid;
  rs_tag_t                gold_tag;
  rs_lam_t                gold_lambda;
  rs_om_t                 gold_omega;
  logic                   gold_len_ok;
  logic    [RS_CNT_W-1:0] gold_len;
  logic                   gate_valid;
  rs_tag_t                gate_tag;
  rs_lam_t                gate_lambda;
  rs_om_t                 gate_omega;
  logic                   gate_len_ok;
  logic    [RS_CNT_W-1:0] gate_len;

  kd_rs_bm gold (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_syn   (i_syn),
      .i_tag   (i_tag),
      .i_drop  (i_drop),
      .o_valid (gold_valid),
      .o_tag   (gold_tag),
      .o_lambda(gold_lambda),
      .o_omega (gold_omega),
      .o_len_ok(gold_len_ok),
      .o_len   (gold_len)
  );

  kd_rs_bm_mutant gate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_syn   (i_syn),
      .i_tag   (i_tag),
      .i_drop  (i_drop),
      .o_valid (gate_valid),
      .o_tag   (gate_tag),
      .o_lambda(gate_lambda),
      .o_omega (gate_omega),
      .o_len_ok(gate_len_ok),
      .o_len   (gate_len)
  );

`ifdef FORMAL
  // START FLAG
  // Both copies power up with equal registers; the flag exists only in the proof.
  // The function task keeps them equal in every cycle, so that every operand meets both copies.
  logic first_r = 1'b1;
  logic start;

  always_ff @(posedge i_clk) first_r <= 1'b0;

`ifdef FUNCTION
  assign start = 1'b1;
`else
  assign start = first_r;
`endif

  // SAME START
  u_same_start :
  assume property (@(posedge i_clk) !start || ((gold.valid_r == gate.valid_r) &&
      (gold.second_r == gate.second_r) && (gold.tag_r == gate.tag_r) &&
      (gold.state_r == gate.state_r)));

  // STAGE FUNCTION
  // A stage result is a function of its operand and the t8 bit alone. The proof assumes that this
  // function is the same in both copies, because the solver does not show two copies of the
  // iteration equal under a condition in reasonable time; the function task checks it.
  for (genvar s = 0; s < STAGES; s++) begin : g_function
    logic same_operand;
    logic same_result;

    assign same_operand = (gold.g_stage[s].src == gate.g_stage[s].src) &&
        (gold.g_stage[s].src_tag.t8 == gate.g_stage[s].src_tag.t8);
    assign same_result = gold.g_stage[s].result == gate.g_stage[s].result;

`ifdef FUNCTION
    a_same_function :
    assert property (@(posedge i_clk) !same_operand || same_result);
`else
    u_same_function :
    assume property (@(posedge i_clk) !same_operand || same_result);
`endif
  end

`ifndef FUNCTION
  // OUTPUTS
  a_same_valid :
  assert property (@(posedge i_clk) gold_valid == gate_valid);
  a_same_tag :
  assert property (@(posedge i_clk) gold_tag == gate_tag);
  a_same_result :
  assert property (@(posedge i_clk) !(gold_valid && gold_tag.active) ||
      ((gold_lambda == gate_lambda) && (gold_omega == gate_omega) &&
       (gold_len_ok == gate_len_ok) && (gold_len == gate_len)));

  // STAGE INVARIANTS
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    a_same_control :
    assert property (@(posedge i_clk) (gold.valid_r[s] == gate.valid_r[s]) &&
        (gold.second_r[s] == gate.second_r[s]) && (gold.tag_r[s] == gate.tag_r[s]));
    a_same_state :
    assert property (@(posedge i_clk) !(gold.valid_r[s] && gold.tag_r[s].active) ||
        (gold.state_r[s] == gate.state_r[s]));
  end
`endif
`endif

endmodule
