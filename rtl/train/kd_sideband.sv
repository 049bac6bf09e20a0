// Sideband framing, CRC-8, request retry and duplicate filtering.
module kd_sideband
  import kd_pkg::*;
  import kd_lane_pkg::*;
#(
    parameter int unsigned RETRY_CYCLES = 512,  // wait for an ack before resending
    parameter int unsigned MAX_TRIES    = 8,    // sends of one request before it fails
    parameter int unsigned ALIVE_CYCLES = 256,  // idle transmitter to an ALIVE message
    parameter int unsigned QUIET_CYCLES = 2048  // no message from the peer to a quiet peer
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // pins
    output logic                           o_sb_tx_valid,
    output logic        [             7:0] o_sb_tx_data,
    input  logic                           i_sb_rx_valid,
    input  logic        [             7:0] i_sb_rx_data,
    // outgoing request
    input  logic                           i_seq_reset,    // with i_req_start: use sequence 0
    input  logic                           i_req_start,
    input  kd_sb_type_e                    i_req_type,
    input  logic        [SB_PAYLOAD_W-1:0] i_req_payload,
    input  logic                           i_req_persist,  // resend without limit
    input  logic                           i_req_cancel,
    output logic                           o_req_busy,
    output logic                           o_req_done,
    output logic        [SB_PAYLOAD_W-1:0] o_ack_payload,
    output logic                           o_req_fail,
    // incoming request
    output logic                           o_ind_valid,
    output kd_sb_type_e                    o_ind_type,
    output logic        [SB_PAYLOAD_W-1:0] o_ind_payload,
    input  logic                           i_rsp_valid,    // ack the last indication
    input  logic        [SB_PAYLOAD_W-1:0] i_rsp_payload,
    // peer watch
    input  logic                           i_alive_en,
    output logic                           o_peer_quiet
);

  localparam int unsigned BYTE_W = $clog2(SB_BYTES);
  localparam int unsigned TIMER_W = $clog2(RETRY_CYCLES + 1);
  localparam int unsigned TRY_W = $clog2(MAX_TRIES + 1);
  localparam int unsigned MSG_W = $bits(kd_sb_msg_t);
  localparam int unsigned ALIVE_W = $clog2(ALIVE_CYCLES + 1);
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  function automatic kd_sb_msg_t seal(logic [7:0] mtype, logic [7:0] seq,
                                      logic [SB_PAYLOAD_W-1:0] payload);
    kd_sb_msg_t msg;
    logic [7:0] crc;
    msg.mtype   = mtype;
    msg.seq     = seq;
    msg.payload = payload;
    crc         = 8'h00;
    crc         = crc8_byte(crc, mtype);
    crc         = crc8_byte(crc, seq);
    for (int b = 0; b < SB_PAYLOAD_W / 8; b++) crc = crc8_byte(crc, payload[8*b+:8]);
    msg.crc = crc;
    return msg;
  endfunction

  // RECEIVE FRAMING
  logic [BYTE_W:0] rx_count_r;
  logic [MSG_W-1:0] rx_shift_r;
  logic [7:0] rx_crc_r;
  logic rx_msg_valid_r;
  logic [7:0] rx_type;
  logic [7:0] rx_seq;
  logic [SB_PAYLOAD_W-1:0] rx_payload;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_count_r     <= '0;
      rx_crc_r       <= '0;
      rx_msg_valid_r <= 1'b0;
    end else begin
      rx_msg_valid_r <= 1'b0;
      if (!i_sb_rx_valid) begin
        rx_count_r <= '0;
        rx_crc_r   <= '0;
      end else if (32'(rx_count_r) < SB_BYTES) begin
        rx_count_r <= rx_count_r + 1'b1;
        rx_crc_r   <= crc8_byte(rx_crc_r, i_sb_rx_data);
        // The CRC over all eight bytes, its own included, is zero
        if (32'(rx_count_r) == SB_BYTES - 1) begin
          rx_msg_valid_r <= (crc8_byte(rx_crc_r, i_sb_rx_data) == 8'h00);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sb_rx_valid) rx_shift_r <= {i_sb_rx_data, rx_shift_r[MSG_W-1:8]};
  end

  // The CRC byte is checked on the fly and not kept
  assign rx_type    = rx_shift_r[7:0];
  assign rx_seq     = rx_shift_r[15:8];
  assign rx_payload = rx_shift_r[16+:SB_PAYLOAD_W];

  // OUTGOING REQUEST STATE
  logic req_busy_r;
  logic req_send_r;
  kd_sb_type_e req_type_r;
  logic [SB_PAYLOAD_W-1:0] req_payload_r;
  logic req_persist_r;
  logic [7:0] req_seq_r;
  logic [TIMER_W-1:0] timer_r;
  logic [TRY_W-1:0] tries_r;
  logic ack_hit;
  logic req_sent;

  assign ack_hit = rx_msg_valid_r && req_busy_r && rx_type == (req_type_r | SB_ACK_BIT)
      && rx_seq == req_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_busy_r    <= 1'b0;
      req_send_r    <= 1'b0;
      req_seq_r     <= '0;
      timer_r       <= '0;
      tries_r       <= '0;
      o_req_done    <= 1'b0;
      o_req_fail    <= 1'b0;
      req_type_r    <= SB_PARAM;
      req_persist_r <= 1'b0;
    end else begin
      o_req_done <= 1'b0;
      o_req_fail <= 1'b0;
      // a start replaces a request that is being cancelled
      if (i_req_cancel && !i_req_start) begin
        req_busy_r <= 1'b0;
        req_send_r <= 1'b0;
      end else if (i_req_start) begin
        req_busy_r    <= 1'b1;
        req_send_r    <= 1'b1;
        req_type_r    <= i_req_type;
        req_payload_r <= i_req_payload;
        req_persist_r <= i_req_persist;
        req_seq_r     <= i_seq_reset ? 8'd0 : req_seq_r + 8'd1;
        timer_r       <= '0;
        tries_r       <= '0;
      end else if (req_busy_r) begin
        if (ack_hit) begin
          req_busy_r    <= 1'b0;
          req_send_r    <= 1'b0;
          o_req_done    <= 1'b1;
          o_ack_payload <= rx_payload;
        end else if (req_sent) begin
          req_send_r <= 1'b0;
          timer_r    <= '0;
          if (!req_persist_r) tries_r <= tries_r + 1'b1;
        end else if (!req_send_r) begin
          timer_r <= timer_r + 1'b1;
          if (32'(timer_r) == RETRY_CYCLES - 1) begin
            if (32'(tries_r) >= MAX_TRIES) begin
              req_busy_r <= 1'b0;
              o_req_fail <= 1'b1;
            end else begin
              req_send_r <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign o_req_busy = req_busy_r;

  // INCOMING REQUESTS
  // A parameter message always reaches the controller, because it opens a new
  // exchange and resets the peer's sequence.
  logic peer_seq_valid_r;
  logic [7:0] peer_seq_r;
  logic ack_stored_r;
  kd_sb_msg_t ack_msg_r;
  kd_sb_msg_t ack_new;
  logic rx_is_req;
  logic rx_dup;
  logic resend_ack;
  logic ind_pending_r;

  assign rx_is_req = rx_msg_valid_r && !rx_type[7] && (rx_type != SB_ALIVE);
  assign rx_dup = rx_is_req && (rx_type != SB_PARAM) && peer_seq_valid_r && (rx_seq == peer_seq_r);
  assign resend_ack = rx_dup && ack_stored_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_seq_valid_r <= 1'b0;
      ack_stored_r     <= 1'b0;
      ind_pending_r    <= 1'b0;
      o_ind_valid      <= 1'b0;
      peer_seq_r       <= '0;
    end else begin
      o_ind_valid <= 1'b0;
      if (rx_is_req && !rx_dup) begin
        peer_seq_valid_r <= 1'b1;
        peer_seq_r       <= rx_seq;
        ack_stored_r     <= 1'b0;
        ind_pending_r    <= 1'b1;
        o_ind_valid      <= 1'b1;
        o_ind_type       <= kd_sb_type_e'(rx_type);
        o_ind_payload    <= rx_payload;
      end else if (i_rsp_valid && ind_pending_r) begin
        ack_stored_r  <= 1'b1;
        ind_pending_r <= 1'b0;
        ack_msg_r     <= ack_new;
      end
    end
  end

  // TRANSMIT
  logic ack_push;
  logic ack_pop;
  logic ack_empty;
  logic ack_full;
  kd_sb_msg_t ack_head;
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] ack_count;  // fullness is enough here
  // verilator lint_on UNUSEDSIGNAL
  logic [BYTE_W:0] tx_count_r;
  logic [MSG_W-1:0] tx_shift_r;
  logic tx_valid_r;
  logic tx_idle;
  logic alive_sent;
  logic [ALIVE_W-1:0] alive_timer_r;

  assign ack_push = (i_rsp_valid && ind_pending_r) || resend_ack;
  assign ack_new  = seal(o_ind_type | SB_ACK_BIT, peer_seq_r, i_rsp_payload);

  kd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(2)
  ) u_ack_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (ack_push && !ack_full),
      .i_data (resend_ack ? ack_msg_r : ack_new),
      .o_full (ack_full),
      .i_pop  (ack_pop),
      .o_data (ack_head),
      .o_empty(ack_empty),
      .o_count(ack_count)
  );

  // One idle cycle separates messages so the receiver can frame them
  assign tx_idle = (tx_count_r == '0) && !tx_valid_r;
  assign ack_pop = tx_idle && !ack_empty;
  assign req_sent = tx_idle && ack_empty && req_send_r && req_busy_r && !i_req_cancel
      && !i_req_start;
  assign alive_sent = tx_idle && ack_empty && !(req_send_r && req_busy_r) && !i_req_start
      && i_alive_en && (alive_timer_r == ALIVE_W'(ALIVE_CYCLES));

  // ALIVE TIMER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_alive_en || ack_pop || req_sent || alive_sent) begin
      alive_timer_r <= '0;
    end else if (alive_timer_r != ALIVE_W'(ALIVE_CYCLES)) begin
      alive_timer_r <= alive_timer_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_count_r <= '0;
      tx_valid_r <= 1'b0;
    end else begin
      if (ack_pop || req_sent || alive_sent) begin
        tx_count_r <= (BYTE_W + 1)'(SB_BYTES);
        tx_valid_r <= 1'b1;
      end else if (tx_count_r != '0) begin
        tx_count_r <= tx_count_r - 1'b1;
        tx_valid_r <= (tx_count_r != (BYTE_W + 1)'(1));
      end else begin
        tx_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_pop) tx_shift_r <= ack_head;
    else if (req_sent) tx_shift_r <= seal(req_type_r, req_seq_r, req_payload_r);
    else if (alive_sent) tx_shift_r <= seal(SB_ALIVE, 8'd0, '0);
    else if (tx_valid_r) tx_shift_r <= {8'h00, tx_shift_r[MSG_W-1:8]};
  end

  // The register is still set in the first cycle of a reset, so the pin is gated
  // to drop a message at once.
  assign o_sb_tx_valid = tx_valid_r && i_rst_n;
  assign o_sb_tx_data  = o_sb_tx_valid ? tx_shift_r[7:0] : 8'h00;

  // PEER WATCH
  // Every good message restarts the watch, so a live peer is never quiet for
  // longer than its ALIVE interval and one message.
  logic [QUIET_W-1:0] quiet_timer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_alive_en || rx_msg_valid_r) begin
      quiet_timer_r <= '0;
    end else if (quiet_timer_r != QUIET_W'(QUIET_CYCLES)) begin
      quiet_timer_r <= quiet_timer_r + 1'b1;
    end
  end

  assign o_peer_quiet = (quiet_timer_r == QUIET_W'(QUIET_CYCLES));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_ack_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rsp_valid && ind_pending_r && resend_ack));
  a_ack_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_push |-> !ack_full);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_start |-> !req_busy_r
      || i_req_cancel);
  a_one_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {ack_pop, req_sent, alive_sent}
  ));
  a_tx_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) |-> !o_sb_tx_valid);
  a_tx_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      tx_valid_r
  ) |-> tx_valid_r [* SB_BYTES] ##1 !tx_valid_r);
`endif

endmodule
