// Every field value against windows of every size, at and across the sequence wrap.
module tb_fv_ack;
  import kd_pkg::*;

  localparam int unsigned BASES = 48;
  localparam int unsigned WATCHDOG = BASES * 65 * 128 + 1000;

  logic i_clk = 1'b0;
  kd_seq_t i_last_acked;
  logic [ACK_W-1:0] i_span;
  logic [ACK_W-1:0] i_true_offset;
  logic [ACK_W-1:0] i_field;
  logic o_true_ok;
  logic o_field_ok;

  kd_fv_ack harness (
      .i_clk        (i_clk),
      .i_last_acked (i_last_acked),
      .i_span       (i_span),
      .i_true_offset(i_true_offset),
      .i_field      (i_field),
      .o_true_ok    (o_true_ok),
      .o_field_ok   (o_field_ok)
  );

  always #1 i_clk = ~i_clk;

  int unsigned cycles = 0;
  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
  end

  int seed = 1;
  int unsigned accepted = 0;
  int unsigned rejected = 0;
  int unsigned wrap_full = 0;

  initial begin
    kd_seq_t base;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_last_acked = '0;
    i_span = '0;
    i_true_offset = '0;
    i_field = '0;
    for (int b = 0; b < BASES; b++) begin
      // the wrap corners first, then random bases
      if (b < 8) base = kd_seq_t'(1024 - 64 + 8 * b);
      else if (b == 8) base = '0;
      else base = kd_seq_t'($urandom);
      for (int span = 0; span <= REPLAY_FLITS; span++) begin
        for (int field = 0; field < 128; field++) begin
          @(negedge i_clk);
          i_last_acked = base;
          i_span = ACK_W'(span);
          i_true_offset = ACK_W'($urandom_range(0, span));
          i_field = ACK_W'(field);
          @(posedge i_clk);
          if (o_field_ok) accepted++;
          else rejected++;
          if (span == REPLAY_FLITS && 32'(base) + span >= 1024 && o_field_ok) wrap_full++;
        end
      end
    end
    $display("RESULT formal_ack accepted=%0d rejected=%0d wrap_full=%0d", accepted, rejected,
             wrap_full);
    // a window of s flits admits s + 1 field values out of 128
    if (accepted != BASES * 65 * 66 / 2) $fatal(1, "TEST FAILED: %0d fields accepted", accepted);
    if (wrap_full == 0) $fatal(1, "TEST FAILED: no full window across the wrap");
    $display("TEST PASSED");
    $finish;
  end

endmodule
