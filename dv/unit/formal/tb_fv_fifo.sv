// Random push, pop and flush into the kd_fifo proof harness, with marked values placed at random.
module tb_fv_fifo;

  localparam int unsigned WIDTH = 3;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned EPOCHS = 400;
  localparam int unsigned EPOCH_CYCLES = 200;
  localparam int unsigned WATCHDOG = EPOCHS * (EPOCH_CYCLES + 10) + 100;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_flush;
  logic i_push;
  logic [WIDTH-1:0] i_data;
  logic i_pop;
  logic [WIDTH-1:0] i_mark_a;
  logic [WIDTH-1:0] i_mark_b;
  logic o_full;
  logic o_empty;
  logic [CW-1:0] o_count;
  logic [WIDTH-1:0] o_data;

  kd_fv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) harness (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_push  (i_push),
      .i_data  (i_data),
      .i_pop   (i_pop),
      .i_mark_a(i_mark_a),
      .i_mark_b(i_mark_b),
      .o_full  (o_full),
      .o_empty (o_empty),
      .o_count (o_count),
      .o_data  (o_data)
  );

  always #1 i_clk = ~i_clk;

  int unsigned cycles = 0;
  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
  end

  // COVERAGE OF THE MARKED PAIR
  int unsigned pairs_out = 0;
  int unsigned full_with_marks = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && harness.out_b && harness.sent_a_r && !i_flush) pairs_out++;
    if (i_rst_n && o_full && harness.in_a_r && harness.in_b_r) full_with_marks++;
  end

  int seed = 1;

  initial begin
    logic sent_a;
    logic sent_b;
    int unsigned free_value;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    i_flush = 1'b0;
    i_push  = 1'b0;
    i_pop   = 1'b0;
    i_data  = '0;
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      // new marks under reset
      @(negedge i_clk);
      i_rst_n = 1'b0;
      i_flush = 1'b0;
      i_push = 1'b0;
      i_pop = 1'b0;
      i_mark_a = WIDTH'($urandom);
      do i_mark_b = WIDTH'($urandom); while (i_mark_b == i_mark_a);
      sent_a = 1'b0;
      sent_b = 1'b0;
      @(negedge i_clk);
      i_rst_n = 1'b1;
      for (int cycle = 0; cycle < EPOCH_CYCLES; cycle++) begin
        @(negedge i_clk);
        i_flush = ($urandom_range(0, 99) == 0);
        i_push  = !o_full && ($urandom_range(0, 2) != 0);
        i_pop   = !o_empty && ($urandom_range(0, 2) != 0);
        do
        free_value = $urandom_range(0, 2 ** WIDTH - 1);
        while (WIDTH'(free_value) == i_mark_a || WIDTH'(free_value) == i_mark_b);
        i_data = WIDTH'(free_value);
        if (i_push && !sent_a && $urandom_range(0, 7) == 0) begin
          i_data = i_mark_a;
          sent_a = !i_flush;
        end else if (i_push && sent_a && !sent_b && $urandom_range(0, 7) == 0) begin
          i_data = i_mark_b;
          sent_b = !i_flush;
        end
      end
    end
    @(negedge i_clk);
    $display("RESULT formal_fifo pairs_out=%0d full_with_marks=%0d", pairs_out, full_with_marks);
    if (pairs_out == 0 || full_with_marks == 0)
      $fatal(1, "TEST FAILED: marked pair never passed through");
    $display("TEST PASSED");
    $finish;
  end

endmodule
