// Reformulated inversionless Berlekamp-Massey, two iterations per cycle, a codeword every two cycles.
module kd_rs_bm
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_valid,   // at most every other cycle
    input  rs_syn_t i_syn,
    input  rs_tag_t i_tag,
    input  logic [(1<<RX_SLOT_W)-1:0] i_drop,  // flits already solved by the fast path
    output logic    o_valid,   // eight cycles after i_valid
    output rs_tag_t o_tag,
    output rs_lam_t o_lambda,  // locator, scaled by a nonzero constant
    output rs_om_t  o_omega,   // evaluator of the same scale
    output logic    o_len_ok,  // register length is at most t
    output logic [RS_CNT_W-1:0] o_len
);

  localparam int unsigned PE_N = 3 * RS_T_MAX + 1;  // 25 processing elements
  localparam int unsigned STAGES = 4;
  localparam int unsigned K_W = 6;

  typedef struct packed {
    logic [PE_N-1:0][7:0] delta;
    logic [PE_N-1:0][7:0] theta;
    gf_t                  gamma;
    logic [K_W-1:0]       k;      // two's complement, r - 2L
  } bm_state_t;

  // ONE ITERATION
  function automatic bm_state_t ribm_step(bm_state_t st);
    bm_state_t nx;
    logic swap;
    swap = (st.delta[0] != 8'h00) && !st.k[K_W-1];
    for (int i = 0; i < PE_N; i++) begin
      gf_t upper;
      upper = (i + 1 < PE_N) ? st.delta[i+1] : 8'h00;
      nx.delta[i] = gf_mul(st.gamma, upper) ^ gf_mul(st.delta[0], st.theta[i]);
      nx.theta[i] = swap ? upper : st.theta[i];
    end
    nx.gamma = swap ? st.delta[0] : st.gamma;
    nx.k = swap ? (~st.k) : (st.k + K_W'(1));
    return nx;
  endfunction

  // INITIAL STATE
  // Syndromes fill elements 0 .. 2t-1 and a one sits at 3t, so that after 2t iterations the
  // locator occupies t .. 2t and the evaluator 0 .. t-1.
  bm_state_t init_state;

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
  // A codeword spends two cycles in each stage: the first takes the previous stage's
  // state, the second its own. Stages 2 and 3 pass 8-parity codewords unchanged.
  bm_state_t [STAGES-1:0] state_r;
  rs_tag_t [STAGES-1:0] tag_r;
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] second_r;  // the stage holds a codeword after its second cycle there

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic take_prev;
    logic take_own;
    bm_state_t src;
    rs_tag_t src_tag;
    bm_state_t result;

    rs_tag_t in_tag;

    if (s == 0) begin : g_first
      assign take_prev = i_valid;
      assign src = take_prev ? init_state : state_r[s];
      assign in_tag = take_prev ? i_tag : tag_r[s];
    end else begin : g_next
      assign take_prev = valid_r[s-1] && second_r[s-1];
      assign src = take_prev ? state_r[s-1] : state_r[s];
      assign in_tag = take_prev ? tag_r[s-1] : tag_r[s];
    end

    // The fast verdict is known before a codeword reaches stage 2, which then stops
    // loading it to save power; its result is discarded anyway.
    always_comb begin
      src_tag = in_tag;
      if (s >= 2 && i_drop[in_tag.slot]) src_tag.active = 1'b0;
    end
    assign take_own = valid_r[s] && !second_r[s];

    if (s >= 2) begin : g_bypass
      assign result = src_tag.t8 ? ribm_step(ribm_step(src)) : src;
    end else begin : g_solve
      assign result = ribm_step(ribm_step(src));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[s]  <= 1'b0;
        second_r[s] <= 1'b0;
      end else begin
        valid_r[s]  <= take_prev || take_own;
        second_r[s] <= take_own;
      end
    end

    // Datapath loads only for codewords with errors
    always_ff @(posedge i_clk) begin
      if (take_prev || take_own) tag_r[s] <= src_tag;
      if ((take_prev || take_own) && src_tag.active) state_r[s] <= result;
    end
  end

  // RESULT
  logic [PE_N-1:0][7:0] fin_delta;
  logic [K_W-1:0] fin_k;

  assign fin_delta = state_r[STAGES-1].delta;
  assign fin_k = state_r[STAGES-1].k;
  assign o_valid = valid_r[STAGES-1] && second_r[STAGES-1];
  assign o_tag = tag_r[STAGES-1];
  assign o_len_ok = !fin_k[K_W-1];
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
  a_no_overtake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(valid_r[0] && !second_r[0]));
  for (genvar s = 1; s < STAGES; s++) begin : g_assert
    a_stage_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[s-1] && second_r[s-1] |-> !(valid_r[s] && !second_r[s]));
  end
  a_len_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_tag.active && o_len_ok |-> !fin_k[0]);
`endif

endmodule
