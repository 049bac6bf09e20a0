// Random packer slots and peer headers into the kd_retry timer harness, with short timeouts and replay limits.
module tb_fv_retry_timer;
  import kd_pkg::*;

  localparam int unsigned CYCLES = 100000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_tx_en;
  logic i_init;
  logic i_abort;
  logic [15:0] i_replay_timeout;
  logic [7:0] i_replay_limit;
  logic i_peer_ack_valid;
  logic [ACK_W-1:0] i_peer_ack;
  logic i_peer_nak;
  logic i_rp_take;
  logic i_new_valid;
  kd_seq_t o_next_seq;
  kd_seq_t o_last_acked;
  logic o_hold_new;
  logic o_rp_valid;
  kd_seq_t o_rp_seq;
  logic o_evt_replay;
  logic o_evt_bad_ack;
  logic o_retrain_req;

  kd_fv_retry_timer harness (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_en         (i_tx_en),
      .i_init          (i_init),
      .i_abort         (i_abort),
      .i_replay_timeout(i_replay_timeout),
      .i_replay_limit  (i_replay_limit),
      .i_peer_ack_valid(i_peer_ack_valid),
      .i_peer_ack      (i_peer_ack),
      .i_peer_nak      (i_peer_nak),
      .i_rp_take       (i_rp_take),
      .i_new_valid     (i_new_valid),
      .o_next_seq      (o_next_seq),
      .o_last_acked    (o_last_acked),
      .o_hold_new      (o_hold_new),
      .o_rp_valid      (o_rp_valid),
      .o_rp_seq        (o_rp_seq),
      .o_evt_replay    (o_evt_replay),
      .o_evt_bad_ack   (o_evt_bad_ack),
      .o_retrain_req   (o_retrain_req)
  );

  always #1 i_clk = ~i_clk;

  int unsigned cycles = 0;
  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
  end

  // COVERAGE OF THE TIMER CORNERS
  int unsigned timeouts = 0;
  int unsigned timeouts_in_replay = 0;
  int unsigned timeouts_zero = 0;
  int unsigned timer_stopped = 0;
  int unsigned retrains_timeout = 0;
  int unsigned retrains_nak = 0;
  int unsigned nak_progress = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && !i_init) begin
      if (harness.timeout_due) timeouts++;
      if (harness.timeout_due && o_rp_valid) timeouts_in_replay++;
      if (harness.timeout_due && i_replay_timeout == '0) timeouts_zero++;
      if (!i_tx_en && harness.outstanding != '0 && harness.quiet_r != '0) timer_stopped++;
      if (harness.retrain_due && !harness.nak_start) retrains_timeout++;
      if (harness.retrain_due && harness.nak_start) retrains_nak++;
      if (harness.nak_start && harness.progress) nak_progress++;
    end
  end

  int seed = 1;

  // Phase of the peer: acks flowing, acks starved, or NAKs
  typedef enum int {
    PEER_FLOW,
    PEER_STARVE,
    PEER_NAK
  } peer_phase_e;

  initial begin
    peer_phase_e phase;
    int unsigned phase_left;
    kd_seq_t newest;
    kd_seq_t span;
    kd_seq_t ack;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    i_tx_en = 1'b0;
    i_init = 1'b0;
    i_abort = 1'b0;
    i_replay_timeout = 16'd12;
    i_replay_limit = 8'd3;
    i_peer_ack_valid = 1'b0;
    i_peer_ack = '0;
    i_peer_nak = 1'b0;
    i_rp_take = 1'b0;
    i_new_valid = 1'b0;
    phase = PEER_FLOW;
    phase_left = 100;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (phase_left == 0) begin
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: phase = PEER_STARVE;
          4: phase = PEER_NAK;
          default: phase = PEER_FLOW;
        endcase
        phase_left = $urandom_range(20, 300);
        i_replay_timeout = ($urandom_range(0, 19) == 0) ? 16'd0 : 16'($urandom_range(1, 40));
        i_replay_limit = 8'($urandom_range(0, 6));
      end
      phase_left--;

      // register writes while the timer runs
      if ($urandom_range(0, 499) == 0) i_replay_timeout = 16'($urandom_range(1, 40));
      if ($urandom_range(0, 499) == 0) i_replay_limit = 8'($urandom_range(1, 6));

      // link events
      i_init = ($urandom_range(0, 19999) == 0);
      i_abort = !i_init && ($urandom_range(0, 1999) == 0);
      i_tx_en = ($urandom_range(0, 49) != 0);

      // packer: one flit per slot, none while a retrain starts
      i_rp_take = 1'b0;
      i_new_valid = 1'b0;
      if (!i_abort && i_tx_en) begin
        if (o_rp_valid) i_rp_take = ($urandom_range(0, 3) == 0);
        else if (!o_hold_new) i_new_valid = ($urandom_range(0, 3) == 0);
      end

      // peer header: a valid ack, a repeated ack, a NAK, or a stray value
      newest = o_next_seq - kd_seq_t'(1);
      span = newest - o_last_acked;
      i_peer_ack_valid = 1'b0;
      i_peer_nak = 1'b0;
      ack = o_last_acked;
      case (phase)
        PEER_FLOW: begin
          i_peer_ack_valid = ($urandom_range(0, 7) == 0);
          ack = o_last_acked + kd_seq_t'($urandom_range(0, 32'(span)));
        end
        PEER_STARVE: i_peer_ack_valid = ($urandom_range(0, 9) == 0);
        default: begin
          i_peer_ack_valid = ($urandom_range(0, 5) == 0);
          i_peer_nak = ($urandom_range(0, 1) == 0);
          ack = o_last_acked + kd_seq_t'($urandom_range(0, 32'(span)));
        end
      endcase
      i_peer_ack = ack[ACK_W-1:0];
      if ($urandom_range(0, 99) == 0) begin
        i_peer_ack_valid = 1'b1;
        i_peer_ack = ACK_W'($urandom);
      end
    end
    @(negedge i_clk);
    $display(
        "RESULT formal_retry_timer timeouts=%0d timeouts_in_replay=%0d timeouts_zero=%0d timer_stopped=%0d",
        timeouts, timeouts_in_replay, timeouts_zero, timer_stopped);
    $display("RESULT formal_retry_timer retrains_timeout=%0d retrains_nak=%0d nak_progress=%0d",
             retrains_timeout, retrains_nak, nak_progress);
    if (timeouts == 0 || timeouts_in_replay == 0 || timeouts_zero == 0 || timer_stopped == 0 ||
        retrains_timeout == 0 || retrains_nak == 0 || nak_progress == 0)
      $fatal(1, "TEST FAILED: a timer corner was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
