// One stage of the Berlekamp-Massey solver, a set number of iterations in each of the two cycles a codeword spends in it.
module kd_rs_bm_stage
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
#(
    parameter int unsigned ITERATIONS = 2,  // chained iterations per cycle
    parameter bit BYPASS = 1'b0,  // pass 8-parity codewords unchanged and drop solved slots
    parameter bit T4_TAP = 1'b0  // 8-parity codewords take one iteration in their second cycle
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,  // codeword after its second cycle upstream
    input rs_bm_state_t i_state,
    input rs_tag_t i_tag,
    input logic i_dropped,  // already solved by the fast path
    input logic [(1<<RX_SLOT_W)-1:0] i_drop,  // flits already solved by the fast path
    output logic o_valid,  // codeword after its second cycle here
    output rs_bm_state_t o_state,
    output rs_tag_t o_tag,
    output logic o_dropped
);

  // ONE ITERATION
  function automatic rs_bm_state_t ribm_step(rs_bm_state_t st);
    rs_bm_state_t nx;
    logic swap;
    swap = (st.delta[0] != 8'h00) && !st.k[RS_BM_K_W-1];
    for (int i = 0; i < RS_BM_PE_N; i++) begin
      gf_t upper;
      upper = (i + 1 < RS_BM_PE_N) ? st.delta[i+1] : 8'h00;
      nx.delta[i] = gf_mul(st.gamma, upper) ^ gf_mul(st.delta[0], st.theta[i]);
      nx.theta[i] = swap ? upper : st.theta[i];
    end
    nx.gamma = swap ? st.delta[0] : st.gamma;
    nx.k = swap ? (~st.k) : (st.k + RS_BM_K_W'(1));
    return nx;
  endfunction

  // OPERAND
  // The first cycle takes the previous stage's state, the second this stage's own.
  rs_bm_state_t state_r;
  rs_tag_t tag_r;
  logic dropped_r;
  logic valid_r;
  logic second_r;  // the codeword has had its second cycle here
  logic take_own;
  rs_bm_state_t src;
  rs_tag_t in_tag;
  rs_tag_t src_tag;
  logic src_dropped;
  rs_bm_state_t result;

  assign take_own = valid_r && !second_r;
  assign src = i_valid ? i_state : state_r;
  assign in_tag = i_valid ? i_tag : tag_r;

  // The fast verdict is known when a codeword enters the bypass stage, which marks it dropped and
  // stops loading it to save power. The mark travels with the codeword, because the verdict register
  // of its slot says nothing about which flit it belongs to by the time the codeword reaches the status.
  always_comb begin
    src_tag = in_tag;
    src_dropped = dropped_r;
    if (i_valid) src_dropped = i_dropped || (BYPASS && i_drop[i_tag.slot]);
    if (src_dropped) src_tag.active = 1'b0;
  end

  // ITERATIONS
  rs_bm_state_t [ITERATIONS:0] chain;

  assign chain[0] = src;
  for (genvar n = 0; n < ITERATIONS; n++) begin : g_iter
    assign chain[n+1] = ribm_step(chain[n]);
  end

  // An 8-parity codeword needs exactly 8 iterations, so the tap stage ends it after the first
  // iteration of its second cycle. More would corrupt the locator.
  if (BYPASS) begin : g_bypass
    assign result = src_tag.t8 ? chain[ITERATIONS] : src;
  end else if (T4_TAP) begin : g_tap
    assign result = (take_own && !src_tag.t8) ? chain[1] : chain[ITERATIONS];
  end else begin : g_solve
    assign result = chain[ITERATIONS];
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      second_r <= 1'b0;
    end else begin
      valid_r  <= i_valid || take_own;
      second_r <= take_own;
    end
  end

  // Datapath loads only for codewords with errors
  always_ff @(posedge i_clk) begin
    if (i_valid || take_own) tag_r <= src_tag;
    if (i_valid || take_own) dropped_r <= src_dropped;
    if ((i_valid || take_own) && src_tag.active) state_r <= result;
  end

  assign o_valid   = valid_r && second_r;
  assign o_state   = state_r;
  assign o_tag     = tag_r;
  assign o_dropped = dropped_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !take_own);
  a_dropped_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && dropped_r |-> !tag_r.active);
  if (!BYPASS) begin : g_no_drop
    a_no_drop_here :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_dropped |=> !dropped_r);
  end
`endif

endmodule
