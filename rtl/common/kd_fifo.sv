// Synchronous first-word-fall-through FIFO in flops.
module kd_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic [   CW-1:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;
  logic [CW-1:0] count_r;
  logic push_ok;
  logic pop_ok;

  assign push_ok = i_push && !o_full;
  assign pop_ok = i_pop && !o_empty;
  assign o_full = (count_r == CW'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_count = count_r;
  assign o_data = mem_r[rd_ptr_r];

  function automatic logic [AW-1:0] ptr_inc(logic [AW-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push_ok) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (pop_ok) rd_ptr_r <= ptr_inc(rd_ptr_r);
      count_r <= count_r + CW'(push_ok) - CW'(pop_ok);
    end
  end

  // Data needs no reset
  always_ff @(posedge i_clk) begin
    if (push_ok) mem_r[wr_ptr_r] <= i_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty));
`endif

endmodule
