// Miter of two chains of BM stages, one with mutant 21, driven alike from the same state.
module kd_fv_rs_bm_21
  import kd_pkg::*;
  import kd_rs_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_valid,
    input rs_bm_state_t                      i_state,  // any state, the initial one included
    input rs_tag_t                           i_tag,
    input logic         [(1<<RX_SLOT_W)-1:0] i_drop
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned TAP_STAGE = 1;
  localparam int unsigned DROP_STAGE = 2;

  // TWO CHAINS
  // Both chains are connected as in kd_rs_bm.
  logic         [STAGES:0] gold_valid;
  rs_bm_state_t [STAGES:0] gold_state;
  rs_tag_t      [STAGES:0] gold_tag;
  logic         [STAGES:0] gold_dropped;
  logic         [STAGES:0] gate_valid;
  rs_bm_state_t [STAGES:0] gate_state;
  rs_tag_t      [STAGES:0] gate_tag;
  logic         [STAGES:0] gate_dropped;

  assign gold_valid[0] = i_valid;
  assign gold_state[0] = i_state;
  assign gold_tag[0]   = i_tag;
  assign gate_valid[0] = i_valid;
  assign gate_state[0] = i_state;
  assign gate_tag[0]   = i_tag;
  assign gold_dropped[0] = 1'b0;
  assign gate_dropped[0] = 1'b0;

  for (genvar s = 0; s < STAGES; s++) begin : g_chain
    kd_rs_bm_stage #(
        .ITERATIONS((s == 0) ? 2 : 3),
        .BYPASS    (s == DROP_STAGE),
        .T4_TAP    (s == TAP_STAGE)
    ) u_gold (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (gold_valid[s]),
        .i_state  (gold_state[s]),
        .i_tag    (gold_tag[s]),
        .i_dropped(gold_dropped[s]),
        .i_drop   (i_drop),
        .o_valid  (gold_valid[s+1]),
        .o_state  (gold_state[s+1]),
        .o_tag    (gold_tag[s+1]),
        .o_dropped(gold_dropped[s+1])
    );

    kd_rs_bm_stage_mutant #(
        .ITERATIONS((s == 0) ? 2 : 3),
        .BYPASS    (s == DROP_STAGE),
        .T4_TAP    (s == TAP_STAGE)
    ) u_gate (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (gate_valid[s]),
        .i_state  (gate_state[s]),
        .i_tag    (gate_tag[s]),
        .i_dropped(gate_dropped[s]),
        .i_drop   (i_drop),
        .o_valid  (gate_valid[s+1]),
        .o_state  (gate_state[s+1]),
        .o_tag    (gate_tag[s+1]),
        .o_dropped(gate_dropped[s+1])
    );
  end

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

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic same_operand;
    logic same_result;

    // SAME START
    u_same_start :
    assume property (@(posedge i_clk) !start || ((g_chain[s].u_gold.valid_r ==
        g_chain[s].u_gate.valid_r) && (g_chain[s].u_gold.second_r == g_chain[s].u_gate.second_r) &&
        (g_chain[s].u_gold.tag_r == g_chain[s].u_gate.tag_r) &&
        (g_chain[s].u_gold.dropped_r == g_chain[s].u_gate.dropped_r) &&
        (g_chain[s].u_gold.state_r == g_chain[s].u_gate.state_r)));

    // STAGE FUNCTION
    // A stage result is a function of its operand, the t8 bit and the cycle alone. The proof assumes that this
    // function is the same in both copies, because the solver does not show two copies of the
    // iteration equal under a condition in reasonable time; the function task checks it.
    assign same_operand = (g_chain[s].u_gold.src == g_chain[s].u_gate.src) &&
        (g_chain[s].u_gold.src_tag.t8 == g_chain[s].u_gate.src_tag.t8) &&
        (g_chain[s].u_gold.take_own == g_chain[s].u_gate.take_own);
    assign same_result = g_chain[s].u_gold.result == g_chain[s].u_gate.result;

`ifdef FUNCTION
    a_same_function :
    assert property (@(posedge i_clk) !same_operand || same_result);
`else
    u_same_function :
    assume property (@(posedge i_clk) !same_operand || same_result);

    // STAGE INVARIANTS
    a_same_control :
    assert property (@(posedge i_clk) (g_chain[s].u_gold.valid_r == g_chain[s].u_gate.valid_r) &&
        (g_chain[s].u_gold.second_r == g_chain[s].u_gate.second_r) &&
        (g_chain[s].u_gold.tag_r == g_chain[s].u_gate.tag_r) &&
        (g_chain[s].u_gold.dropped_r == g_chain[s].u_gate.dropped_r));
    a_same_state :
    assert property (@(posedge i_clk) !(g_chain[s].u_gold.valid_r && g_chain[s].u_gold.tag_r.active) ||
        (g_chain[s].u_gold.state_r == g_chain[s].u_gate.state_r));
`endif
  end

`ifndef FUNCTION
  // OUTPUTS
  // kd_rs_bm forms its outputs from the valid, tag and state of the last stage alone.
  a_same_valid :
  assert property (@(posedge i_clk) gold_valid[STAGES] == gate_valid[STAGES]);
  a_same_tag :
  assert property (@(posedge i_clk) gold_tag[STAGES] == gate_tag[STAGES]);
  a_same_dropped :
  assert property (@(posedge i_clk) gold_dropped[STAGES] == gate_dropped[STAGES]);
  a_same_result :
  assert property (@(posedge i_clk) !(gold_valid[STAGES] && gold_tag[STAGES].active) ||
      (gold_state[STAGES] == gate_state[STAGES]));
`endif
`endif

endmodule
