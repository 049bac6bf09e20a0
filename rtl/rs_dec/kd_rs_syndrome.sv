// Line-rate syndromes of both codewords of a flit, one beat per cycle.
module kd_rs_syndrome
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_rs_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_valid,  // beat accepted
    input  logic     i_first,  // beat 0
    input  logic     i_last,   // beat 3
    input  kd_beat_t i_beat,
    output logic     o_valid,  // one cycle after the last beat
    output rs_syn_t  o_syn_a,
    output rs_syn_t  o_syn_b
);

  rs_syn_t acc_a_r;
  rs_syn_t acc_b_r;
  rs_syn_t acc_a_nxt;
  rs_syn_t acc_b_nxt;
  logic    done_r;

  // BEAT CONTRIBUTION
  // Symbol k of the beat has degree 31 - k within the beat, and the running sum
  // moves up 32 degrees per beat (Horner in blocks of 32 symbols).
  for (genvar j = 1; j <= RS_NSYN; j++) begin : g_syn
    logic [RS_SYM_PER_BEAT-1:0][7:0] terms_a;
    logic [RS_SYM_PER_BEAT-1:0][7:0] terms_b;
    gf_t carry_a;
    gf_t carry_b;

    for (genvar k = 0; k < RS_SYM_PER_BEAT; k++) begin : g_sym
      assign terms_a[k] = gf_mul_apow(i_beat[16*k+:8], j * (RS_SYM_PER_BEAT - 1 - k));
      assign terms_b[k] = gf_mul_apow(i_beat[16*k+8+:8], j * (RS_SYM_PER_BEAT - 1 - k));
    end

    assign carry_a = i_first ? 8'h00 : gf_mul_apow(acc_a_r[j-1], j * RS_SYM_PER_BEAT);
    assign carry_b = i_first ? 8'h00 : gf_mul_apow(acc_b_r[j-1], j * RS_SYM_PER_BEAT);
    assign acc_a_nxt[j-1] = carry_a ^ gf_xor32(terms_a);
    assign acc_b_nxt[j-1] = carry_b ^ gf_xor32(terms_b);
  end

  // ACCUMULATORS
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      acc_a_r <= acc_a_nxt;
      acc_b_r <= acc_b_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= i_valid && i_last;
    end
  end

  assign o_valid = done_r;
  assign o_syn_a = acc_a_r;
  assign o_syn_b = acc_b_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(i_first && i_last));
`endif

endmodule
