// Proof harness for kd_fifo: order, no loss or duplication, count and full flags.
module kd_fv_fifo #(
    parameter  int unsigned WIDTH = 4,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CW    = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    input  logic [WIDTH-1:0] i_mark_a,  // first marked value, held for the run
    input  logic [WIDTH-1:0] i_mark_b,  // second marked value, pushed after the first
    output logic             o_full,
    output logic             o_empty,
    output logic [   CW-1:0] o_count,
    output logic [WIDTH-1:0] o_data
);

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

  // MODEL
  // Two marked values stand for any pair of entries, because the FIFO never looks at its data.
  // Each is followed by the number of entries ahead of it.
  logic push_ok;
  logic pop_ok;
  logic push_a;
  logic push_b;
  logic [CW-1:0] occupancy_r;
  logic [CW-1:0] occupancy_left;  // entries after this cycle's pop
  logic sent_a_r;
  logic sent_b_r;
  logic in_a_r;
  logic in_b_r;
  logic [CW-1:0] ahead_a_r;
  logic [CW-1:0] ahead_b_r;
  logic head_a;
  logic head_b;
  logic out_a;
  logic out_b;

  assign push_ok = i_push && !o_full;
  assign pop_ok = i_pop && !o_empty;
  assign push_a = push_ok && (i_data == i_mark_a);
  assign push_b = push_ok && (i_data == i_mark_b);
  assign occupancy_left = occupancy_r - CW'(pop_ok);
  assign head_a = in_a_r && (ahead_a_r == '0);
  assign head_b = in_b_r && (ahead_b_r == '0);
  assign out_a = pop_ok && (o_data == i_mark_a);
  assign out_b = pop_ok && (o_data == i_mark_b);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
      sent_a_r <= 1'b0;
      sent_b_r <= 1'b0;
      in_a_r <= 1'b0;
      in_b_r <= 1'b0;
      ahead_a_r <= '0;
      ahead_b_r <= '0;
    end else if (i_flush) begin
      occupancy_r <= '0;
      in_a_r <= 1'b0;
      in_b_r <= 1'b0;
    end else begin
      occupancy_r <= occupancy_left + CW'(push_ok);

      if (push_a) begin
        sent_a_r  <= 1'b1;
        in_a_r    <= 1'b1;
        ahead_a_r <= occupancy_left;
      end else if (pop_ok && in_a_r) begin
        if (head_a) in_a_r <= 1'b0;
        else ahead_a_r <= ahead_a_r - 1'b1;
      end

      if (push_b) begin
        sent_b_r  <= 1'b1;
        in_b_r    <= 1'b1;
        ahead_b_r <= occupancy_left;
      end else if (pop_ok && in_b_r) begin
        if (head_b) in_b_r <= 1'b0;
        else ahead_b_r <= ahead_b_r - 1'b1;
      end
    end
  end

`ifdef FORMAL
  // FORMAL FORM (one expression per property)
  // Reset in the first cycle; the flag exists only in the proof.
  logic first_r = 1'b1;
  always_ff @(posedge i_clk) first_r <= 1'b0;

  u_first_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  u_marks_differ :
  assume property (@(posedge i_clk) i_mark_a != i_mark_b);
  u_marks_held :
  assume property (@(posedge i_clk) first_r || (i_mark_a == $past(
      i_mark_a
  ) && i_mark_b == $past(
      i_mark_b
  )));
  u_push_obeys_full :
  assume property (@(posedge i_clk) !i_rst_n || !(i_push && o_full));
  u_pop_obeys_empty :
  assume property (@(posedge i_clk) !i_rst_n || !(i_pop && o_empty));
  u_mark_a_once :
  assume property (@(posedge i_clk) !i_rst_n || !(push_a && sent_a_r));
  u_mark_b_once_after_a :
  assume property (@(posedge i_clk) !i_rst_n || !(push_b && (sent_b_r || !sent_a_r)));

  a_count :
  assert property (@(posedge i_clk) !i_rst_n || (o_count == occupancy_r));
  a_full :
  assert property (@(posedge i_clk) !i_rst_n || (o_full == (occupancy_r == CW'(DEPTH))));
  a_empty :
  assert property (@(posedge i_clk) !i_rst_n || (o_empty == (occupancy_r == '0)));
  a_bound :
  assert property (@(posedge i_clk) !i_rst_n || (o_count <= CW'(DEPTH)));
  a_head_a :
  assert property (@(posedge i_clk) !i_rst_n || !head_a || (!o_empty && o_data == i_mark_a));
  a_head_b :
  assert property (@(posedge i_clk) !i_rst_n || !head_b || (!o_empty && o_data == i_mark_b));
  a_out_a_once :
  assert property (@(posedge i_clk) !i_rst_n || !out_a || head_a);
  a_out_b_once :
  assert property (@(posedge i_clk) !i_rst_n || !out_b || head_b);
  a_order :
  assert property (@(posedge i_clk) !i_rst_n || !out_b || !in_a_r);

  c_both_out :
  cover property (@(posedge i_clk) i_rst_n && out_b && sent_a_r && !i_flush);
  c_full_with_marks :
  cover property (@(posedge i_clk) i_rst_n && o_full && in_a_r && in_b_r);
`else
  // CONCURRENT FORM (simulation)
  u_marks_differ :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_mark_a != i_mark_b);
  u_marks_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ##1 $stable(
      i_mark_a
  ) && $stable(
      i_mark_b
  ));
  u_push_obeys_full :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push);
  u_pop_obeys_empty :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop);
  u_mark_a_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) sent_a_r |-> !push_a);
  u_mark_b_once_after_a :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) push_b |-> sent_a_r && !sent_b_r);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == occupancy_r);
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full == (occupancy_r == CW'(DEPTH)));
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (occupancy_r == '0));
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= CW'(DEPTH));
  a_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_a |-> !o_empty && o_data == i_mark_a);
  a_head_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_b |-> !o_empty && o_data == i_mark_b);
  a_out_a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_a |-> head_a);
  a_out_b_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_b |-> head_b);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_b |-> !in_a_r);
`endif

endmodule
