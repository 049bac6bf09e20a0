// In-order flit decisions at verdict time: header fields, sequence check, NAK and delivery per slot.
module kd_rx_order
  import kd_pkg::*;
#(
    localparam int unsigned RX_SLOTS = 1 << RX_SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,
    input logic i_link_down,

    // raw beats and their CRC
    input logic                     i_abort,
    input logic                     i_raw_valid,
    input kd_hdr_t                  i_raw_hdr,
    input logic    [BEAT_IDX_W-1:0] i_raw_idx,
    input logic                     i_crc_valid,
    input logic    [          31:0] i_crc_calc,
    input logic    [          31:0] i_crc_rcvd,

    // decoder status and CRC correction term
    input logic                           i_status_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot, the verdict and the header corrections are used
    input kd_dec_status_t                 i_status,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           i_fix_valid,
    input logic           [         31:0] i_fix_delta,
    input logic           [RX_SLOT_W-1:0] i_fix_slot,

    // header fields for the transmitter
    output logic                   o_peer_ack_valid,
    output logic    [   ACK_W-1:0] o_peer_ack,
    output logic                   o_peer_nak,
    output logic                   o_peer_credit_valid,
    output logic    [         2:0] o_peer_credit_class,
    output logic    [CREDIT_W-1:0] o_peer_credit_count,
    output kd_seq_t                o_local_ack,
    output logic                   o_local_ack_valid,
    output logic                   o_nak_pending,
    input  logic                   i_nak_sent,

    // sequence number that leaves the window at each delivery
    output logic             o_seq_retire_valid,
    output logic [ACK_W-1:0] o_seq_retire,

    // per-slot decisions for the beat path, including the one taken in this cycle
    output logic [ RX_SLOTS-1:0] o_slot_decided,
    output logic [ RX_SLOTS-1:0] o_slot_deliver,
    output logic [ RX_SLOTS-1:0] o_slot_control,
    output logic [ RX_SLOTS-1:0] o_slot_pass,
    input  logic                 i_slot_release,
    input  logic [RX_SLOT_W-1:0] i_slot_release_id,

    // no verdict waits for an older one
    output logic o_idle
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam int unsigned HDR_BYTES = 4;

  typedef logic [RX_SLOT_W-1:0] slot_t;

  // RAW HEADERS
  // Slots are counted as in the decoder and the joiner: a flit takes the next slot when its last
  // raw beat arrives, and a beat that comes with the abort is kept only when it is the last one.
  slot_t raw_slot_r;
  slot_t crc_slot_r;
  logic raw_take;
  logic raw_last;
  logic alloc;
  kd_hdr_t raw_hdr_r[RX_SLOTS];
  logic [RX_SLOTS-1:0] crc_seen_r;
  logic [31:0] crc_diff_r[RX_SLOTS];  // calculated ^ received
  logic [RX_SLOTS-1:0] pending_r;  // raw beat 0 taken, flit not yet decided
  logic [RX_SLOTS-1:0] stale_r;  // pending at link-up
  logic [RX_SLOTS-1:0] early_r;  // raw beat 0 taken while the own link was down
  logic [31:0] crc_diff_in;

  assign raw_last = i_raw_valid && (i_raw_idx == LAST_BEAT);
  assign raw_take = i_raw_valid && (!i_abort || raw_last);
  assign alloc = raw_take && (i_raw_idx == '0);
  assign crc_diff_in = i_crc_calc ^ i_crc_rcvd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_slot_r <= '0;
      crc_slot_r <= '0;
      crc_seen_r <= '0;
    end else begin
      if (raw_last) raw_slot_r <= raw_slot_r + 1'b1;
      if (i_crc_valid) crc_slot_r <= crc_slot_r + 1'b1;
      if (alloc) crc_seen_r[raw_slot_r] <= 1'b0;
      if (i_crc_valid) crc_seen_r[crc_slot_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) raw_hdr_r[raw_slot_r] <= i_raw_hdr;
    if (i_crc_valid) crc_diff_r[crc_slot_r] <= crc_diff_in;
  end

  // HEADER CORRECTION
  // The status error list corrects the four header bytes, so the header is known before the
  // corrected beat 0 leaves the decoder.
  logic [31:0] status_flip;
  kd_hdr_t hdr_r[RX_SLOTS];  // corrected
  logic [RX_SLOTS-1:0] uncorr_r;

  always_comb begin
    status_flip = '0;
    for (int e = 0; e < MAX_ERRS; e++) begin
      for (int b = 0; b < HDR_BYTES; b++) begin
        if (i_status.errs[e].valid && (i_status.errs[e].pos == 8'(b)))
          status_flip[8*b+:8] = status_flip[8*b+:8] ^ i_status.errs[e].value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_status_valid) begin
      hdr_r[i_status.slot]    <= raw_hdr_r[i_status.slot] ^ kd_hdr_t'(status_flip);
      uncorr_r[i_status.slot] <= i_status.uncorrectable;
    end
  end

  // VERDICT
  logic fix_crc_here;
  logic [31:0] fix_crc_diff;
  logic fix_pass;
  logic [RX_SLOTS-1:0] ready_r;  // verdict in, waiting for older flits
  logic [RX_SLOTS-1:0] pass_r;
  slot_t head_r;

  assign fix_crc_here = crc_seen_r[i_fix_slot] || (i_crc_valid && (crc_slot_r == i_fix_slot));
  assign fix_crc_diff = crc_seen_r[i_fix_slot] ? crc_diff_r[i_fix_slot] : crc_diff_in;
  assign fix_pass = !uncorr_r[i_fix_slot] && ((fix_crc_diff ^ i_fix_delta) == '0);

  // FLIT DECISION
  // Flits are decided in slot order. A verdict for the head slot is used in the cycle it
  // arrives, and one that overtook an older flit waits in its slot.
  logic take;
  logic take_pass;
  logic take_stale;
  logic take_early;
  // verilator lint_off UNUSEDSIGNAL
  // The LL bit is the joiner's
  kd_hdr_t take_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic payload_now;
  kd_seq_t seq_diff;
  logic deliver_now;
  logic gap_now;
  logic nak_cause;

  kd_seq_t expected_r;
  kd_seq_t expected_nxt;
  logic ack_valid_r;
  logic ack_valid_nxt;
  logic episode_r;
  logic episode_nxt;
  logic nak_pending_r;
  logic nak_pending_nxt;

  assign take = ready_r[head_r] || (i_fix_valid && (i_fix_slot == head_r));
  assign take_pass = ready_r[head_r] ? pass_r[head_r] : fix_pass;
  assign take_hdr = hdr_r[head_r];
  assign take_stale = stale_r[head_r];
  assign take_early = early_r[head_r];
  assign payload_now = take_pass && !take_stale && !take_early
      && ((take_hdr.ftype == FT_PAYLOAD) || (take_hdr.ftype == FT_SPLIT));
  assign seq_diff = take_hdr.seq - expected_r;
  assign deliver_now = payload_now && (seq_diff == '0);
  // Behind the expected number is a duplicate, ahead of it a gap
  assign gap_now = payload_now && (seq_diff != '0) && !seq_diff[SEQ_W-1];
  assign nak_cause = take && !take_stale && !take_early && (!take_pass || gap_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      head_r  <= '0;
    end else begin
      if (i_fix_valid) ready_r[i_fix_slot] <= 1'b1;
      if (take) begin
        ready_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fix_valid) pass_r[i_fix_slot] <= fix_pass;
  end

  always_comb begin
    expected_nxt    = expected_r;
    ack_valid_nxt   = ack_valid_r;
    episode_nxt     = episode_r;
    nak_pending_nxt = nak_pending_r;
    if (i_nak_sent) nak_pending_nxt = 1'b0;
    if (take && deliver_now) begin
      expected_nxt  = expected_r + 1'b1;
      ack_valid_nxt = 1'b1;
      episode_nxt   = 1'b0;
    end
    if (nak_cause && !episode_r) begin
      episode_nxt     = 1'b1;
      nak_pending_nxt = 1'b1;
    end
    if (i_init) begin
      expected_nxt    = '0;
      ack_valid_nxt   = 1'b0;
      episode_nxt     = 1'b0;
      nak_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r    <= '0;
      ack_valid_r   <= 1'b0;
      episode_r     <= 1'b0;
      nak_pending_r <= 1'b0;
    end else begin
      expected_r    <= expected_nxt;
      ack_valid_r   <= ack_valid_nxt;
      episode_r     <= episode_nxt;
      nak_pending_r <= nak_pending_nxt;
    end
  end

  assign o_local_ack = expected_r - 1'b1;
  assign o_local_ack_valid = ack_valid_r;
  assign o_nak_pending = nak_pending_r;

  // SLOT DECISIONS
  // A decision stays until the beat path has passed the last beat of its flit.
  logic [RX_SLOTS-1:0] decided_r;
  logic [RX_SLOTS-1:0] deliver_r;
  logic [RX_SLOTS-1:0] control_r;
  logic [RX_SLOTS-1:0] taken_pass_r;
  logic [RX_SLOTS-1:0] take_mask;

  always_comb begin
    take_mask = '0;
    take_mask[head_r] = take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_r <= '0;
    end else begin
      if (i_slot_release) decided_r[i_slot_release_id] <= 1'b0;
      if (take) decided_r[head_r] <= 1'b1;
    end
  end

  // EARLY FLITS
  // The peer sends flits from its own link-up, which can come a READY resend period before ours. Until
  // our bridges count the link as up they would drop the lines, so such a flit is neither delivered nor
  // counted for a NAK, and the peer resends it after our first NAK or its replay timeout. Its ack, credit
  // and control words are kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) early_r <= '0;
    else if (alloc) early_r[raw_slot_r] <= i_link_down;
  end

  // STALE FLITS
  // A flit still undecided at link-up belongs to the previous link. It is decided in its turn but
  // neither delivered nor counted for a NAK, and its header fields and control words are dropped.
  // A flit decided in the cycle of the link-up loses only its header fields, because the
  // transmitter clears its counters in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      stale_r   <= '0;
    end else begin
      if (take) pending_r[head_r] <= 1'b0;
      if (i_init) stale_r <= stale_r | (pending_r & ~take_mask);
      if (alloc) begin
        pending_r[raw_slot_r] <= 1'b1;
        stale_r[raw_slot_r]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      deliver_r[head_r] <= deliver_now;
      control_r[head_r] <= take_pass && !take_stale && (take_hdr.ftype == FT_CONTROL);
      taken_pass_r[head_r] <= take_pass;
    end
  end

  assign o_slot_decided = decided_r | take_mask;
  assign o_slot_deliver = (deliver_r & ~take_mask) | (take_mask & {RX_SLOTS{deliver_now}});
  assign o_slot_control = (control_r & ~take_mask) |
      (take_mask & {RX_SLOTS{take_pass && !take_stale && (take_hdr.ftype == FT_CONTROL)}});
  assign o_slot_pass = (taken_pass_r & ~take_mask) | (take_mask & {RX_SLOTS{take_pass}});

  // WINDOW RETIRE
  // Delivering seq opens seq + 64 at the top of the window, whose low bits name seq - 64.
  logic seq_retire_valid_r;
  logic [ACK_W-1:0] seq_retire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seq_retire_valid_r <= 1'b0;
    else seq_retire_valid_r <= take && deliver_now && !i_init;
  end

  always_ff @(posedge i_clk) begin
    if (take) seq_retire_r <= take_hdr.seq[ACK_W-1:0] + ACK_W'(REPLAY_FLITS);
  end

  assign o_seq_retire_valid = seq_retire_valid_r;
  assign o_seq_retire = seq_retire_r;

  // HEADER OUTPUTS
  logic peer_valid_r;
  logic [ACK_W-1:0] peer_ack_r;
  logic peer_nak_r;
  logic [2:0] peer_credit_class_r;
  logic [CREDIT_W-1:0] peer_credit_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) peer_valid_r <= 1'b0;
    else peer_valid_r <= take && take_pass && !take_stale && !i_init;
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      peer_ack_r          <= take_hdr.ack;
      peer_nak_r          <= take_hdr.nak;
      peer_credit_class_r <= take_hdr.credit_class;
      peer_credit_count_r <= take_hdr.credit_count;
    end
  end

  assign o_peer_ack_valid    = peer_valid_r;
  assign o_peer_ack          = peer_ack_r;
  assign o_peer_nak          = peer_nak_r;
  assign o_peer_credit_valid = peer_valid_r;
  assign o_peer_credit_class = peer_credit_class_r;
  assign o_peer_credit_count = peer_credit_count_r;

  assign o_idle              = (ready_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // One verdict per slot, after the CRC, taken once
  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fix_valid |-> !ready_r[i_fix_slot]);
  a_verdict_after_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fix_valid |-> fix_crc_here);
  a_take_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !decided_r[head_r]);
  a_release_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_release |-> o_slot_decided[i_slot_release_id]);
  a_nak_sent_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nak_sent |-> nak_pending_r);
  // A flit of the previous link changes nothing of the new one
  a_stale_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && take_stale) |-> !deliver_now && !nak_cause && !o_slot_control[head_r]);
  // A flit of the peer that came before our link-up reaches no bridge and starts no NAK
  a_early_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && take_early) |-> !deliver_now && !nak_cause);
  a_early_only_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (alloc && !i_link_down) |=> !early_r[$past(
      raw_slot_r
  )]);
  a_stale_no_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take && take_stale) |=> !o_peer_ack_valid);
`endif

endmodule
