// Reformulated inversionless Berlekamp-Massey in three stages, a codeword every two cycles.
module kd_rs_bm
  import kd_pkg::*;
  import kd_rs_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_valid,   // at most every other cycle
    input  rs_syn_t i_syn,
    input  rs_tag_t i_tag,
    input  logic [(1<<RX_SLOT_W)-1:0] i_drop,  // flits already solved by the fast path
    output logic    o_valid,   // six cycles after i_valid
    output rs_tag_t o_tag,
    output logic    o_dropped, // solved by the fast path, result not used
    output rs_lam_t o_lambda,  // locator, scaled by a nonzero constant
    output rs_om_t  o_omega,   // evaluator of the same scale
    output logic    o_len_ok,  // register length is at most t
    output logic [RS_CNT_W-1:0] o_len
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned TAP_STAGE = 1;  // last iterations of an 8-parity codeword
  localparam int unsigned DROP_STAGE = 2;  // entered after the fast verdict
  localparam int unsigned LATENCY = 2 * STAGES;

  // INITIAL STATE
  // Syndromes fill elements 0 .. 2t-1 and a one sits at 3t, so that after 2t iterations the
  // locator occupies t .. 2t and the evaluator 0 .. t-1.
  rs_bm_state_t init_state;

  always_comb begin
    init_state = '0;
    for (int i = 0; i < RS_NSYN; i++) begin
      if (i_tag.t8 || i < 8) begin
        init_state.delta[i] = i_syn[i];
        init_state.theta[i] = i_syn[i];
      end
    end
    if (i_tag.t8) begin
      init_state.delta[24] = 8'h01;
      init_state.theta[24] = 8'h01;
    end else begin
      init_state.delta[12] = 8'h01;
      init_state.theta[12] = 8'h01;
    end
    init_state.gamma = 8'h01;
  end

  // STAGES
  // A codeword spends two cycles in each stage. Stage 0 runs two iterations per cycle, because its
  // first cycle also carries the codeword select and the t mask, and stages 1 and 2 run three. A
  // 16-parity codeword gets 4 + 6 + 6 iterations. An 8-parity codeword gets 4 + 4 in stages 0 and 1
  // and passes stage 2 unchanged.
  logic [STAGES:0] chain_valid;
  rs_bm_state_t [STAGES:0] chain_state;
  rs_tag_t [STAGES:0] chain_tag;
  logic [STAGES:0] chain_dropped;

  assign chain_valid[0]   = i_valid;
  assign chain_state[0]   = init_state;
  assign chain_tag[0]     = i_tag;
  assign chain_dropped[0] = 1'b0;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    kd_rs_bm_stage #(
        .ITERATIONS((s == 0) ? 2 : 3),
        .BYPASS    (s == DROP_STAGE),
        .T4_TAP    (s == TAP_STAGE)
    ) u_stage (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (chain_valid[s]),
        .i_state  (chain_state[s]),
        .i_tag    (chain_tag[s]),
        .i_dropped(chain_dropped[s]),
        .i_drop   (i_drop),
        .o_valid  (chain_valid[s+1]),
        .o_state  (chain_state[s+1]),
        .o_tag    (chain_tag[s+1]),
        .o_dropped(chain_dropped[s+1])
    );
  end

  // RESULT
  logic [RS_BM_PE_N-1:0][7:0] fin_delta;
  logic [RS_BM_K_W-1:0] fin_k;

  assign fin_delta = chain_state[STAGES].delta;
  assign fin_k = chain_state[STAGES].k;
  assign o_valid = chain_valid[STAGES];
  assign o_tag = chain_tag[STAGES];
  assign o_dropped = chain_dropped[STAGES];
  assign o_len_ok = !fin_k[RS_BM_K_W-1];
  // L = t - k/2 with k even and nonnegative
  assign o_len = (o_tag.t8 ? RS_CNT_W'(8) : RS_CNT_W'(4)) - fin_k[RS_CNT_W:1];

  always_comb begin
    o_lambda = '0;
    o_omega  = '0;
    for (int i = 0; i < RS_LAM_N; i++) begin
      if (o_tag.t8) o_lambda[i] = fin_delta[8+i];
      else if (i <= 4) o_lambda[i] = fin_delta[4+i];
    end
    for (int i = 0; i < RS_OM_N; i++) begin
      if (o_tag.t8 || i < 4) o_omega[i] = fin_delta[i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_input_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid);
  // A dropped codeword keeps its valid, so the latency holds for every codeword
  a_bm_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);
  a_len_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_tag.active && o_len_ok |-> !fin_k[0]);
`endif

endmodule
