// Random push and pop against a queue model, with flushes and reset.
module tb_kd_fifo;
  import kd_pkg::*;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = 5;
  localparam int unsigned CYCLES = 20000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_flush;
  logic i_push;
  logic [WIDTH-1:0] i_data;
  logic o_full;
  logic i_pop;
  logic [WIDTH-1:0] o_data;
  logic o_empty;
  logic [$clog2(DEPTH+1)-1:0] o_count;

  kd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (o_full),
      .i_pop  (i_pop),
      .o_data (o_data),
      .o_empty(o_empty),
      .o_count(o_count)
  );

  always #1 i_clk = ~i_clk;

  logic [WIDTH-1:0] model[$];
  int unsigned errors = 0;
  int seed = 1;

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    i_flush = 1'b0;
    i_push  = 1'b0;
    i_pop   = 1'b0;
    i_data  = '0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (o_count != model.size()) begin
        $display("TEST FAILED: count %0d, model %0d at cycle %0d", o_count, model.size(), cycle);
        errors++;
      end
      if (!o_empty && o_data != model[0]) begin
        $display("TEST FAILED: data %h, model %h at cycle %0d", o_data, model[0], cycle);
        errors++;
      end
      i_flush = ($urandom_range(0, 499) == 0);
      i_push  = !o_full && ($urandom_range(0, 3) != 0);
      i_pop   = !o_empty && ($urandom_range(0, 2) != 0);
      i_data  = WIDTH'($urandom);
      @(posedge i_clk);
      if (i_flush) model.delete();
      else begin
        if (i_pop) void'(model.pop_front());
        if (i_push) model.push_back(i_data);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
