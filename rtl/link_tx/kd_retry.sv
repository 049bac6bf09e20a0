// Replay buffer and go-back-N retry controller.
module kd_retry
  import kd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_tx_en,
    input  logic        i_init,
    input  logic        i_abort,
    input  logic [15:0] i_replay_timeout,
    input  logic [ 7:0] i_replay_limit,
    output logic        o_retrain_req,
    output logic        o_evt_replay,
    output logic        o_evt_bad_ack,

    // peer headers that passed their CRC
    input logic             i_peer_ack_valid,
    input logic [ACK_W-1:0] i_peer_ack,
    input logic             i_peer_nak,

    // to and from the packer
    output kd_seq_t                   o_next_seq,
    output kd_seq_t                   o_last_acked,
    output logic                      o_hold_new,
    output logic                      o_rp_valid,
    output kd_seq_t                   o_rp_seq,
    output logic                      o_rp_ll,
    output logic     [WORD_IDX_W-1:0] o_rp_end,
    input  logic                      i_rp_take,
    input  logic                      i_rp_rd_en,
    input  kd_seq_t                   i_rp_rd_seq,
    input  logic     [BEAT_IDX_W-1:0] i_rp_rd_beat,
    output kd_beat_t                  o_rp_data,
    input  logic                      i_new_valid,
    input  logic     [WORD_IDX_W-1:0] i_new_end,
    input  logic                      i_new_ll,
    input  logic                      i_st_valid,
    input  kd_seq_t                   i_st_seq,
    input  logic     [BEAT_IDX_W-1:0] i_st_idx,
    input  kd_beat_t                  i_st_data
);

  localparam int unsigned ENTRY_W = $clog2(REPLAY_FLITS);
  localparam int unsigned RAM_DEPTH = REPLAY_FLITS * FLIT_BEATS;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);
  localparam int unsigned SPAN_W = ENTRY_W + 1;  // 0 to 64 flits

  // REPLAY BUFFER
  logic [RAM_AW-1:0] wr_addr;
  logic [RAM_AW-1:0] rd_addr;

  assign wr_addr = {i_st_seq[ENTRY_W-1:0], i_st_idx};
  assign rd_addr = {i_rp_rd_seq[ENTRY_W-1:0], i_rp_rd_beat};

  kd_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BEAT_W),
      .WRITE_ON_FALL(1'b1)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (i_st_valid),
      .i_wr_addr(wr_addr),
      .i_wr_data(i_st_data),
      .i_rd_en  (i_rp_rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(o_rp_data)
  );

  // Packed end and LL flag of each stored flit
  logic [WORD_IDX_W-1:0] entry_end_r[REPLAY_FLITS];
  logic entry_ll_r[REPLAY_FLITS];

  always_ff @(posedge i_clk) begin
    if (i_new_valid) begin
      entry_end_r[o_next_seq[ENTRY_W-1:0]] <= i_new_end;
      entry_ll_r[o_next_seq[ENTRY_W-1:0]]  <= i_new_ll;
    end
  end

  // PEER HEADER INPUT
  logic ack_valid_r;
  logic [ACK_W-1:0] ack_r;
  logic nak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r <= 1'b0;
      ack_r <= '0;
      nak_r <= 1'b0;
    end else begin
      ack_valid_r <= i_peer_ack_valid && !i_init;
      ack_r <= i_peer_ack;
      nak_r <= i_peer_nak && !i_init;
    end
  end

  // WINDOW STATE
  kd_seq_t newest_r;  // newest flit sent new
  kd_seq_t last_acked_r;
  logic replaying_r;
  kd_seq_t replay_ptr_r;  // next flit to resend
  logic [15:0] timer_r;
  logic [7:0] stalls_r;  // replays since the last ack progress

  logic [SPAN_W-1:0] outstanding;
  logic [ACK_W-1:0] ack_offset;
  logic ack_in_range;
  logic ack_good;
  logic ack_bad;
  kd_seq_t acked;
  logic progress;
  logic ack_covers_newest;

  assign outstanding = SPAN_W'(newest_r - last_acked_r);
  assign ack_offset = ack_r - last_acked_r[ACK_W-1:0];
  assign ack_in_range = (SPAN_W'(ack_offset) <= outstanding);
  assign ack_good = ack_valid_r && ack_in_range;
  assign ack_bad = ack_valid_r && !ack_in_range;
  assign acked = last_acked_r + kd_seq_t'(ack_offset);
  assign progress = ack_good && (ack_offset != '0);
  assign ack_covers_newest = (SPAN_W'(ack_offset) == outstanding);

  // Replay pointer after this cycle's take
  logic taken_last;
  logic replaying_taken;
  kd_seq_t ptr_taken;
  logic [SPAN_W-1:0] ptr_pos;

  assign taken_last = i_rp_take && (replay_ptr_r == newest_r);
  assign replaying_taken = replaying_r && !taken_last;
  assign ptr_taken = i_rp_take ? replay_ptr_r + kd_seq_t'(1) : replay_ptr_r;
  assign ptr_pos = SPAN_W'(ptr_taken - last_acked_r);

  // Timer: cycles without ack progress while flits are unacked and the link is up
  logic timeout;

  assign timeout = i_tx_en && (outstanding != '0) && (timer_r >= i_replay_timeout) && !progress;

  // NEXT STATE
  logic replaying_nxt;
  kd_seq_t replay_ptr_nxt;
  logic replay_start;

  always_comb begin
    replaying_nxt  = replaying_taken;
    replay_ptr_nxt = ptr_taken;
    replay_start   = 1'b0;

    // timeout restarts from the oldest unacked flit
    if (timeout) begin
      replaying_nxt  = 1'b1;
      replay_ptr_nxt = last_acked_r + kd_seq_t'(1);
      replay_start   = 1'b1;
    end

    if (ack_good) begin
      if (nak_r) begin
        // go back to the flit after the ack, also during a replay
        replaying_nxt  = !ack_covers_newest;
        replay_ptr_nxt = acked + kd_seq_t'(1);
        replay_start   = !ack_covers_newest;
      end else if (replaying_nxt && SPAN_W'(ack_offset) >= ptr_pos) begin
        // an ack that reaches the pointer moves it past the ack, or ends the replay
        replaying_nxt  = !ack_covers_newest;
        replay_ptr_nxt = acked + kd_seq_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_r <= '1;
      last_acked_r <= '1;
      replaying_r <= 1'b0;
      replay_ptr_r <= '0;
      timer_r <= '0;
      stalls_r <= '0;
      o_retrain_req <= 1'b0;
      o_evt_replay <= 1'b0;
      o_evt_bad_ack <= 1'b0;
    end else begin
      o_retrain_req <= 1'b0;
      o_evt_replay  <= replay_start;
      o_evt_bad_ack <= ack_bad;

      if (i_new_valid) newest_r <= newest_r + kd_seq_t'(1);
      if (ack_good) last_acked_r <= acked;
      replaying_r  <= replaying_nxt;
      replay_ptr_r <= replay_ptr_nxt;

      if (progress || replay_start || outstanding == '0 || !i_tx_en) timer_r <= '0;
      else if (timer_r != '1) timer_r <= timer_r + 16'd1;

      if (progress) begin
        stalls_r <= '0;
      end else if (replay_start) begin
        if (stalls_r + 8'd1 >= i_replay_limit) begin
          stalls_r <= '0;
          o_retrain_req <= 1'b1;
        end else begin
          stalls_r <= stalls_r + 8'd1;
        end
      end

      // a retrain keeps the window and resends from the oldest unacked flit
      if (i_abort) begin
        replaying_r  <= (ack_good ? !ack_covers_newest : (outstanding != '0));
        replay_ptr_r <= (ack_good ? acked : last_acked_r) + kd_seq_t'(1);
        timer_r      <= '0;
      end

      // A header of the old link seen at init is dropped, and so are its events
      if (i_init) begin
        newest_r <= '1;
        last_acked_r <= '1;
        replaying_r <= 1'b0;
        timer_r <= '0;
        stalls_r <= '0;
        o_retrain_req <= 1'b0;
        o_evt_replay <= 1'b0;
        o_evt_bad_ack <= 1'b0;
      end
    end
  end

  // TO THE PACKER
  assign o_next_seq = newest_r + kd_seq_t'(1);
  assign o_last_acked = last_acked_r;
  assign o_hold_new = replaying_r || (outstanding == SPAN_W'(REPLAY_FLITS));
  assign o_rp_valid = replaying_r;
  assign o_rp_seq = replay_ptr_r;
  assign o_rp_ll = entry_ll_r[replay_ptr_r[ENTRY_W-1:0]];
  assign o_rp_end = entry_end_r[replay_ptr_r[ENTRY_W-1:0]];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding <= SPAN_W'(REPLAY_FLITS));
  a_pointer_unacked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replaying_r |-> SPAN_W'(replay_ptr_r - last_acked_r) >= SPAN_W'(1) &&
      SPAN_W'(replay_ptr_r - last_acked_r) <= outstanding);
  a_take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rp_take |-> o_rp_valid);
  a_no_new_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> !o_hold_new);
  a_store_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_st_valid |-> SPAN_W'(i_st_seq - last_acked_r) >= SPAN_W'(1));
  // an entry may be acked while its beats are read, but it is never overwritten by then
  a_read_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rp_rd_en |-> kd_seq_t'(newest_r - i_rp_rd_seq) < kd_seq_t'(REPLAY_FLITS));
`endif

endmodule
