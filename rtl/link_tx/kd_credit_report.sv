// Chooses the credit class reported in each transmitted header.
module kd_credit_report
  import kd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] i_freed_count,

    input  logic                i_report,  // a header takes the choice this cycle
    output logic [         2:0] o_class,
    output logic [CREDIT_W-1:0] o_count
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned FORCE_RR_HEADERS = 8;

  logic [NC-1:0][CREDIT_W-1:0] reported_r;
  logic [NC-1:0][CREDIT_W-1:0] unreported_r;
  logic [3:0][2:0] pair_class_r;
  logic [3:0][CREDIT_W-1:0] pair_value_r;
  logic [2:0] best_class_r;
  logic best_zero_r;
  logic [2:0] rr_ptr_r;
  logic [2:0] since_rr_r;
  logic use_rr;

  // UNREPORTED COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unreported_r <= '0;
    end else begin
      for (int c = 0; c < NC; c++) unreported_r[c] <= i_freed_count[c] - reported_r[c];
    end
  end

  // LARGEST, IN TWO STAGES
  // The choice trails a report by three cycles, which is less than the shortest flit slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_class_r <= '0;
      pair_value_r <= '0;
      best_class_r <= '0;
      best_zero_r  <= 1'b1;
    end else begin
      for (int p = 0; p < 4; p++) begin
        if (unreported_r[2*p+1] > unreported_r[2*p]) begin
          pair_class_r[p] <= 3'(2 * p + 1);
          pair_value_r[p] <= unreported_r[2*p+1];
        end else begin
          pair_class_r[p] <= 3'(2 * p);
          pair_value_r[p] <= unreported_r[2*p];
        end
      end
      begin
        logic [2:0] class_a;
        logic [2:0] class_b;
        logic [CREDIT_W-1:0] value_a;
        logic [CREDIT_W-1:0] value_b;
        class_a = (pair_value_r[1] > pair_value_r[0]) ? pair_class_r[1] : pair_class_r[0];
        value_a = (pair_value_r[1] > pair_value_r[0]) ? pair_value_r[1] : pair_value_r[0];
        class_b = (pair_value_r[3] > pair_value_r[2]) ? pair_class_r[3] : pair_class_r[2];
        value_b = (pair_value_r[3] > pair_value_r[2]) ? pair_value_r[3] : pair_value_r[2];
        best_class_r <= (value_b > value_a) ? class_b : class_a;
        best_zero_r  <= (value_a == '0) && (value_b == '0);
      end
    end
  end

  // CHOICE
  assign use_rr  = best_zero_r || (since_rr_r == 3'(FORCE_RR_HEADERS - 1));
  assign o_class = use_rr ? rr_ptr_r : best_class_r;
  assign o_count = i_freed_count[o_class];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r <= '0;
      rr_ptr_r   <= '0;
      since_rr_r <= '0;
    end else begin
      if (i_report) begin
        reported_r[o_class] <= o_count;
        if (use_rr) begin
          rr_ptr_r   <= rr_ptr_r + 3'd1;
          since_rr_r <= '0;
        end else begin
          since_rr_r <= since_rr_r + 3'd1;
        end
      end
      if (i_init) begin
        reported_r <= '0;
        since_rr_r <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rr_every_eighth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_report && !use_rr |-> since_rr_r < 3'(FORCE_RR_HEADERS - 1));
`endif

endmodule
