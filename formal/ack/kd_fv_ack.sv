// Proof harness for kd_pkg::ack_expand and the ack validity rule over every value.
module kd_fv_ack
  import kd_pkg::*;
(
    input  logic                i_clk,
    input  kd_seq_t             i_last_acked,
    input  logic    [ACK_W-1:0] i_span,         // newest_sent - last_acked, 0 to 64
    input  logic    [ACK_W-1:0] i_true_offset,  // true ack - last_acked, 0 to span
    input  logic    [ACK_W-1:0] i_field,        // any received ack field
    output logic                o_true_ok,
    output logic                o_field_ok
);

  localparam int unsigned WINDOW = REPLAY_FLITS;

  // SPECIFICATION RULE
  // a is accepted when (a - last_acked) mod 1024 <= (newest_sent - last_acked) mod 1024
  function automatic logic accepted(kd_seq_t last_acked, kd_seq_t newest, kd_seq_t a);
    kd_seq_t a_dist;
    kd_seq_t n_dist;
    a_dist = a - last_acked;
    n_dist = newest - last_acked;
    return a_dist <= n_dist;
  endfunction

  kd_seq_t newest;
  kd_seq_t true_ack;
  kd_seq_t true_expanded;
  kd_seq_t field_expanded;
  logic [ACK_W-1:0] field_distance;  // (field - last_acked) mod 128
  logic field_in_window;

  assign newest = i_last_acked + kd_seq_t'(i_span);
  assign true_ack = i_last_acked + kd_seq_t'(i_true_offset);
  assign true_expanded = ack_expand(i_last_acked, true_ack[ACK_W-1:0]);
  assign field_expanded = ack_expand(i_last_acked, i_field);
  assign field_distance = i_field - i_last_acked[ACK_W-1:0];
  assign field_in_window = (field_distance <= i_span);
  assign o_true_ok = accepted(i_last_acked, newest, true_expanded);
  assign o_field_ok = accepted(i_last_acked, newest, field_expanded);

  // Every condition below is combinational, so one step covers every input value.
`ifdef FORMAL
  // FORMAL FORM (one expression per property)
  u_window :
  assume property (@(posedge i_clk) 32'(i_span) <= WINDOW);
  u_true_in_window :
  assume property (@(posedge i_clk) i_true_offset <= i_span);

  a_true_expands :
  assert property (@(posedge i_clk) true_expanded == true_ack);
  a_true_accepted :
  assert property (@(posedge i_clk) o_true_ok);
  a_nak_oldest_accepted :
  assert property (@(posedge i_clk) accepted(
      i_last_acked, newest, ack_expand(i_last_acked, i_last_acked[ACK_W-1:0])
  ));
  a_field_rule :
  assert property (@(posedge i_clk) o_field_ok == field_in_window);
  a_field_accepted_in_window :
  assert property (@(posedge i_clk) !o_field_ok || kd_seq_t'(field_expanded - i_last_acked) <= kd_seq_t'(i_span));
  a_field_rejected_never_sent :
  assert property (@(posedge i_clk) o_field_ok || (i_field != true_ack[ACK_W-1:0]));

  c_full_window_wrap :
  cover property (@(posedge i_clk) 32'(i_span) == WINDOW && newest < i_last_acked && o_field_ok);
  c_rejected :
  cover property (@(posedge i_clk) 32'(i_span) == WINDOW && !o_field_ok);
`else
  // CONCURRENT FORM (simulation)
  u_window :
  assume property (@(posedge i_clk) 32'(i_span) <= WINDOW);
  u_true_in_window :
  assume property (@(posedge i_clk) i_true_offset <= i_span);

  a_true_expands :
  assert property (@(posedge i_clk) true_expanded == true_ack);
  a_true_accepted :
  assert property (@(posedge i_clk) o_true_ok);
  a_nak_oldest_accepted :
  assert property (@(posedge i_clk) accepted(
      i_last_acked, newest, ack_expand(i_last_acked, i_last_acked[ACK_W-1:0])
  ));
  a_field_rule :
  assert property (@(posedge i_clk) o_field_ok == field_in_window);
  a_field_accepted_in_window :
  assert property (@(posedge i_clk) o_field_ok |->
      kd_seq_t'(field_expanded - i_last_acked) <= kd_seq_t'(i_span));
  a_field_rejected_never_sent :
  assert property (@(posedge i_clk) !o_field_ok |-> i_field != true_ack[ACK_W-1:0]);
`endif

endmodule
