// One stage of the Berlekamp-Massey solver, two iterations over the two cycles a codeword spends in it.
module kd_rs_bm_stage
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
#(
    parameter bit BYPASS = 1'b0  // pass 8-parity codewords unchanged and drop solved slots
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,  // codeword after its second cycle upstream
    input  rs_bm_state_t                      i_state,
    input  rs_tag_t                           i_tag,
    input  logic         [(1<<RX_SLOT_W)-1:0] i_drop,   // flits already solved by the fast path
    output logic                              o_valid,  // codeword after its second cycle here
    output rs_bm_state_t                      o_state,
    output rs_tag_t                           o_tag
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
  logic valid_r;
  logic second_r;  // the codeword has had its second cycle here
  logic take_own;
  rs_bm_state_t src;
  rs_tag_t in_tag;
  rs_tag_t src_tag;
  rs_bm_state_t result;

  assign take_own = valid_r && !second_r;
  assign src = i_valid ? i_state : state_r;
  assign in_tag = i_valid ? i_tag : tag_r;

  // The fast verdict is known before a codeword reaches the bypass stages, which then stop
  // loading it to save power; its result is discarded anyway.
  always_comb begin
    src_tag = in_tag;
    if (BYPASS && i_drop[in_tag.slot]) src_tag.active = 1'b0;
  end

  // TWO ITERATIONS
  if (BYPASS) begin : g_bypass
    assign result = src_tag.t8 ? ribm_step(ribm_step(src)) : src;
  end else begin : g_solve
    assign result = ribm_step(ribm_step(src));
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
    if ((i_valid || take_own) && src_tag.active) state_r <= result;
  end

  assign o_valid = valid_r && second_r;
  assign o_state = state_r;
  assign o_tag   = tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !take_own);
`endif

endmodule
