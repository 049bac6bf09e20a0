// Proof harness for kd_retry: window bound, sequence order, ack rule and replay start and order.
module kd_fv_retry
  import kd_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_tx_en,
    input  logic                i_init,
    input  logic                i_abort,
    input  logic    [     15:0] i_replay_timeout,
    input  logic    [      7:0] i_replay_limit,
    input  logic                i_peer_ack_valid,
    input  logic    [ACK_W-1:0] i_peer_ack,
    input  logic                i_peer_nak,
    input  logic                i_rp_take,
    input  logic                i_new_valid,
    output kd_seq_t             o_next_seq,
    output kd_seq_t             o_last_acked,
    output logic                o_hold_new,
    output logic                o_rp_valid,
    output kd_seq_t             o_rp_seq,
    output logic                o_evt_replay,
    output logic                o_evt_bad_ack,
    output logic                o_retrain_req
);

  localparam int unsigned WINDOW = REPLAY_FLITS;

  // The replay data path is left open: no store, no read, no end or LL flag per entry.
  // verilator lint_off UNUSEDSIGNAL
  // Outputs of the open data path
  logic rp_ll;
  logic [WORD_IDX_W-1:0] rp_end;
  kd_beat_t rp_data;
  // verilator lint_on UNUSEDSIGNAL

  kd_retry dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_en         (i_tx_en),
      .i_init          (i_init),
      .i_abort         (i_abort),
      .i_replay_timeout(i_replay_timeout),
      .i_replay_limit  (i_replay_limit),
      .o_retrain_req   (o_retrain_req),
      .o_evt_replay    (o_evt_replay),
      .o_evt_bad_ack   (o_evt_bad_ack),
      .i_peer_ack_valid(i_peer_ack_valid),
      .i_peer_ack      (i_peer_ack),
      .i_peer_nak      (i_peer_nak),
      .o_next_seq      (o_next_seq),
      .o_last_acked    (o_last_acked),
      .o_hold_new      (o_hold_new),
      .o_rp_valid      (o_rp_valid),
      .o_rp_seq        (o_rp_seq),
      .o_rp_ll         (rp_ll),
      .o_rp_end        (rp_end),
      .i_rp_take       (i_rp_take),
      .i_rp_rd_en      (1'b0),
      .i_rp_rd_seq     ('0),
      .i_rp_rd_beat    ('0),
      .o_rp_data       (rp_data),
      .i_new_valid     (i_new_valid),
      .i_new_end       ('0),
      .i_new_ll        (1'b0),
      .i_st_valid      (1'b0),
      .i_st_seq        ('0),
      .i_st_idx        ('0),
      .i_st_data       ('0)
  );

  // SPECIFICATION MODEL
  // The ack rule is evaluated on the ports in the cycle in which the unit acts on a header, one cycle after it
  // arrives.
  kd_seq_t newest;
  kd_seq_t outstanding;
  kd_seq_t seq_model_r;

  assign newest = o_next_seq - kd_seq_t'(1);
  assign outstanding = newest - o_last_acked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) seq_model_r <= '0;
    else if (i_new_valid) seq_model_r <= seq_model_r + kd_seq_t'(1);
  end

  logic hdr_valid_r;
  logic [ACK_W-1:0] hdr_ack_r;
  logic hdr_nak_r;
  kd_seq_t expanded;
  logic ack_valid;
  logic nak_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
      hdr_ack_r   <= '0;
      hdr_nak_r   <= 1'b0;
    end else begin
      // a header seen at init belongs to the old link and is dropped
      hdr_valid_r <= i_peer_ack_valid && !i_init;
      hdr_ack_r   <= i_peer_ack;
      hdr_nak_r   <= i_peer_nak;
    end
  end

  assign expanded  = o_last_acked + kd_seq_t'({3'b000, hdr_ack_r - o_last_acked[ACK_W-1:0]});
  assign ack_valid = hdr_valid_r && (kd_seq_t'(expanded - o_last_acked) <= outstanding);
  assign nak_valid = ack_valid && hdr_nak_r;

  // Values of the previous cycle for the one-expression form
  // verilator lint_off UNUSEDSIGNAL
  // Some are read only by that form
  logic init_q;
  logic abort_q;
  logic ack_valid_q;
  logic ack_bad_q;
  logic nak_valid_q;
  kd_seq_t expanded_q;
  kd_seq_t last_acked_q;
  kd_seq_t newest_q;
  logic rp_valid_q;
  kd_seq_t rp_seq_q;
  logic take_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_q       <= 1'b1;
      abort_q      <= 1'b0;
      ack_valid_q  <= 1'b0;
      ack_bad_q    <= 1'b0;
      nak_valid_q  <= 1'b0;
      expanded_q   <= '0;
      last_acked_q <= '0;
      newest_q     <= '0;
      rp_valid_q   <= 1'b0;
      rp_seq_q     <= '0;
      take_q       <= 1'b0;
    end else begin
      init_q       <= i_init;
      abort_q      <= i_abort;
      ack_valid_q  <= ack_valid;
      ack_bad_q    <= hdr_valid_r && !ack_valid && !i_init;
      nak_valid_q  <= nak_valid;
      expanded_q   <= expanded;
      last_acked_q <= o_last_acked;
      newest_q     <= newest;
      rp_valid_q   <= o_rp_valid;
      rp_seq_q     <= o_rp_seq;
      take_q       <= i_rp_take;
    end
  end

  // Replay pointer expected after one step: the next flit, or the flit after the new last_acked when an ack
  // has passed it
  kd_seq_t step_seq;
  kd_seq_t step_dist;
  logic step_last;
  kd_seq_t step_expect;

  assign step_seq = rp_seq_q + kd_seq_t'(take_q);
  assign step_dist = step_seq - o_last_acked;
  assign step_last = take_q && (rp_seq_q == newest_q);
  assign step_expect = (step_dist >= kd_seq_t'(1) && step_dist <= outstanding) ?
      step_seq : o_last_acked + kd_seq_t'(1);

  // Cases checked on the cycle after the event
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the one-expression form
  logic after_quiet;  // no init, retrain, valid NAK or timeout in the previous cycle
  logic after_nak;
  logic after_abort;
  // verilator lint_on UNUSEDSIGNAL

  assign after_quiet = !init_q && !abort_q && !nak_valid_q && !o_evt_replay;
  assign after_nak   = !init_q && !abort_q && nak_valid_q;
  assign after_abort = !init_q && abort_q;

`ifdef FORMAL
  // FORMAL FORM (one expression per property)
  // Reset in the first cycle; the flag exists only in the proof.
  logic first_r = 1'b1;
  always_ff @(posedge i_clk) first_r <= 1'b0;

  u_first_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  u_new_obeys_hold :
  assume property (@(posedge i_clk) !i_rst_n || !(i_new_valid && o_hold_new));
  u_take_when_replaying :
  assume property (@(posedge i_clk) !i_rst_n || !(i_rp_take && !o_rp_valid));
  u_one_flit_per_slot :
  assume property (@(posedge i_clk) !(i_new_valid && i_rp_take));
  u_no_flit_on_abort :
  assume property (@(posedge i_clk) !(i_abort && (i_new_valid || i_rp_take)));

  a_window :
  assert property (@(posedge i_clk) !i_rst_n || 32'(outstanding) <= WINDOW);
  a_seq_order :
  assert property (@(posedge i_clk) !i_rst_n || o_next_seq == seq_model_r);
  a_hold_full :
  assert property (@(posedge i_clk) !i_rst_n || 32'(outstanding) != WINDOW || o_hold_new);
  a_hold_replay :
  assert property (@(posedge i_clk) !i_rst_n || !o_rp_valid || o_hold_new);
  a_replay_in_window :
  assert property (@(posedge i_clk) !i_rst_n || !o_rp_valid || (kd_seq_t'(
      o_rp_seq - o_last_acked
  ) >= kd_seq_t'(1) && kd_seq_t'(
      o_rp_seq - o_last_acked
  ) <= outstanding));
  a_ack_update :
  assert property (@(posedge i_clk) !i_rst_n || init_q ||
      o_last_acked == (ack_valid_q ? expanded_q : last_acked_q));
  a_bad_ack :
  assert property (@(posedge i_clk) !i_rst_n || o_evt_bad_ack == ack_bad_q);
  a_nak_replay :
  assert property (@(posedge i_clk) !i_rst_n || !after_nak || expanded_q == newest_q ||
      (o_rp_valid && o_rp_seq == expanded_q + kd_seq_t'(1) && o_evt_replay));
  a_nak_all_acked :
  assert property (@(posedge i_clk) !i_rst_n || !after_nak || expanded_q != newest_q || !o_rp_valid);
  a_replay_from_oldest :
  assert property (@(posedge i_clk) !i_rst_n || !o_evt_replay || init_q || abort_q ||
      (o_rp_valid && o_rp_seq == o_last_acked + kd_seq_t'(1)));
  a_abort_replay :
  assert property (@(posedge i_clk) !i_rst_n || !after_abort ||
      (o_rp_valid == (outstanding != '0) &&
      (!o_rp_valid || o_rp_seq == o_last_acked + kd_seq_t'(1))));
  a_replay_step :
  assert property (@(posedge i_clk) !i_rst_n || !after_quiet || !rp_valid_q ||
      (o_rp_valid == (!step_last && outstanding != '0) && (!o_rp_valid || o_rp_seq == step_expect)));
  a_no_spurious_replay :
  assert property (@(posedge i_clk) !i_rst_n || !after_quiet || rp_valid_q || !o_rp_valid);

  c_nak_during_replay :
  cover property (@(posedge i_clk) i_rst_n && after_nak && rp_valid_q && expanded_q != newest_q);
  c_bad_ack :
  cover property (@(posedge i_clk) i_rst_n && o_evt_bad_ack);
  c_ack_passes_pointer :
  cover property (@(posedge i_clk) i_rst_n && after_quiet && rp_valid_q && o_rp_valid &&
      o_rp_seq != step_seq);
  c_abort_replay :
  cover property (@(posedge i_clk) i_rst_n && after_abort && o_rp_valid);
`else
  // CONCURRENT FORM (simulation)
  u_new_obeys_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) o_hold_new |-> !i_new_valid);
  u_take_when_replaying :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rp_take |-> o_rp_valid);
  u_one_flit_per_slot :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !(i_new_valid && i_rp_take));
  u_no_flit_on_abort :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !i_new_valid && !i_rp_take);

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding) <= WINDOW);
  a_seq_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_next_seq == seq_model_r);
  a_hold_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding) == WINDOW |-> o_hold_new);
  a_hold_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rp_valid |-> o_hold_new);
  a_replay_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rp_valid |->
      kd_seq_t'(o_rp_seq - o_last_acked) >= kd_seq_t'(1) &&
      kd_seq_t'(o_rp_seq - o_last_acked) <= outstanding);
  a_ack_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init |=> o_last_acked == ($past(
      ack_valid
  ) ? $past(
      expanded
  ) : $past(
      o_last_acked
  )));
  a_bad_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_evt_bad_ack == $past(
      hdr_valid_r && !ack_valid && !i_init
  ));
  a_nak_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nak_valid && !i_init && !i_abort && expanded != newest |=>
      o_rp_valid && o_rp_seq == $past(
      expanded
  ) + kd_seq_t'(1) && o_evt_replay);
  a_nak_all_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nak_valid && !i_init && !i_abort && expanded == newest |=> !o_rp_valid);
  a_replay_from_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init && !i_abort ##1 o_evt_replay |->
      o_rp_valid && o_rp_seq == o_last_acked + kd_seq_t'(1));
  a_abort_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort && !i_init |=>
      o_rp_valid == (outstanding != '0) && (!o_rp_valid || o_rp_seq == o_last_acked + kd_seq_t'(1)));
  a_replay_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rp_valid && !i_init && !i_abort && !nak_valid ##1 !o_evt_replay |->
      o_rp_valid == (!step_last && outstanding != '0) && (!o_rp_valid || o_rp_seq == step_expect));
  a_no_spurious_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_rp_valid && !i_init && !i_abort && !nak_valid ##1 !o_evt_replay |-> !o_rp_valid);
`endif

endmodule
