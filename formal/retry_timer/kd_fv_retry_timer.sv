// Proof harness for kd_retry: replay timer and the retrain request after REPLAY_LIMIT replays.
module kd_fv_retry_timer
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

  localparam logic [15:0] TIMER_MAX = '1;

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

  // ACK RULE ON THE PORTS
  // The unit acts on a header one cycle after it arrives.
  kd_seq_t newest;
  kd_seq_t outstanding;

  assign newest = o_next_seq - kd_seq_t'(1);
  assign outstanding = newest - o_last_acked;

  logic hdr_valid_r;
  logic [ACK_W-1:0] hdr_ack_r;
  logic hdr_nak_r;
  kd_seq_t expanded;
  logic ack_valid;
  logic progress;  // the ack advances
  logic nak_start;  // a valid NAK starts a replay

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
      hdr_ack_r   <= '0;
      hdr_nak_r   <= 1'b0;
    end else begin
      // a header seen at init belongs to the old link and is dropped
      hdr_valid_r <= i_peer_ack_valid && !i_init;
      hdr_ack_r   <= i_peer_ack;
      hdr_nak_r   <= i_peer_nak && !i_init;
    end
  end

  assign expanded  = o_last_acked + kd_seq_t'({3'b000, hdr_ack_r - o_last_acked[ACK_W-1:0]});
  assign ack_valid = hdr_valid_r && (kd_seq_t'(expanded - o_last_acked) <= outstanding);
  assign progress  = ack_valid && (expanded != o_last_acked);
  assign nak_start = ack_valid && hdr_nak_r && (expanded != newest);

  // SPECIFICATION MODEL
  // quiet_r counts the cycles since the ack last advanced, a replay last started, the window was last empty,
  // the link was last down, or a retrain or link-up. A timeout is due once the count reaches
  // REPLAY_TIMEOUT while flits are unacked.
  logic [15:0] quiet_r;
  logic [7:0] stalls_r;  // replay starts since the ack last advanced
  logic timeout_due;
  logic replay_due;
  logic retrain_due;
  logic restart;

  assign timeout_due = i_tx_en && (outstanding != '0) && !progress && (quiet_r >= i_replay_timeout);
  assign replay_due = timeout_due || nak_start;
  assign retrain_due = replay_due && !progress && (stalls_r + 8'd1 >= i_replay_limit);
  assign restart = progress || replay_due || (outstanding == '0) || !i_tx_en || i_abort || i_init;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r  <= '0;
      stalls_r <= '0;
    end else begin
      if (restart) quiet_r <= '0;
      else if (quiet_r != TIMER_MAX) quiet_r <= quiet_r + 16'd1;

      if (i_init || progress || retrain_due) stalls_r <= '0;
      else if (replay_due) stalls_r <= stalls_r + 8'd1;
    end
  end

  // Values of the previous cycle for the one-expression form
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the one-expression form
  logic init_q;
  logic timeout_q;
  logic replay_q;
  logic retrain_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_q    <= 1'b1;
      timeout_q <= 1'b0;
      replay_q  <= 1'b0;
      retrain_q <= 1'b0;
    end else begin
      init_q    <= i_init;
      timeout_q <= timeout_due;
      replay_q  <= replay_due;
      retrain_q <= retrain_due;
    end
  end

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

  a_timeout_from_oldest :
  assert property (@(posedge i_clk) !i_rst_n || init_q || !timeout_q ||
      (o_evt_replay && o_rp_valid && o_rp_seq == o_last_acked + kd_seq_t'(1)));
  a_replay_only_when_due :
  assert property (@(posedge i_clk) !i_rst_n || init_q || replay_q || !o_evt_replay);
  a_retrain_after_limit :
  assert property (@(posedge i_clk) !i_rst_n || init_q || o_retrain_req == retrain_q);
  a_inv_timer :
  assert property (@(posedge i_clk) !i_rst_n || dut.timer_r == quiet_r);
  a_inv_stalls :
  assert property (@(posedge i_clk) !i_rst_n || dut.stalls_r == stalls_r);
  a_inv_header :
  assert property (@(posedge i_clk) !i_rst_n || (dut.ack_valid_r == hdr_valid_r && dut.ack_r == hdr_ack_r &&
      dut.nak_r == hdr_nak_r));
  a_inv_window :
  assert property (@(posedge i_clk) !i_rst_n || 32'(outstanding) <= REPLAY_FLITS);

  c_timeout_in_replay :
  cover property (@(posedge i_clk) i_rst_n && timeout_due && o_rp_valid && o_rp_seq != o_last_acked +
      kd_seq_t'(1) && i_replay_timeout == 16'd2);
  c_timeout_after_ack :
  cover property (@(posedge i_clk) i_rst_n && timeout_due && i_replay_timeout == 16'd3 &&
      o_last_acked != '1);
  c_retrain_second_timeout :
  cover property (@(posedge i_clk) i_rst_n && o_retrain_req && !init_q && i_replay_limit == 8'd2 &&
      i_replay_timeout == 16'd1);
  c_retrain_nak :
  cover property (@(posedge i_clk) i_rst_n && retrain_due && nak_start && i_replay_limit == 8'd3);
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

  a_timeout_from_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timeout_due && !i_init |=>
      o_evt_replay && o_rp_valid && o_rp_seq == o_last_acked + kd_seq_t'(1));
  a_replay_only_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !replay_due && !i_init |=> !o_evt_replay);
  a_retrain_after_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init |=> o_retrain_req == $past(
      retrain_due
  ));
  a_inv_timer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut.timer_r == quiet_r);
  a_inv_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut.stalls_r == stalls_r);
  a_inv_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dut.ack_valid_r == hdr_valid_r && dut.ack_r == hdr_ack_r && dut.nak_r == hdr_nak_r);
  a_inv_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding) <= REPLAY_FLITS);
`endif

endmodule
