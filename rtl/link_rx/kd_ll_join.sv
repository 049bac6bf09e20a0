// Per-slot join of raw CRC, decoder status and CRC term into flit and LL verdicts.
module kd_ll_join
  import kd_pkg::*;
#(
    localparam int unsigned RX_SLOTS = 1 << RX_SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // link state
    input logic i_init,
    input logic i_link_down,

    // raw flits and their CRC
    input logic                         i_abort,
    input logic                         i_raw_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the type, the LL bit and the message number are kept
    input kd_hdr_t                      i_raw_hdr,
    input kd_ll_desc_t                  i_raw_desc,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [BEAT_IDX_W-1:0] i_raw_idx,
    input kd_width_e                    i_raw_width,
    input logic        [          63:0] i_raw_low,    // words 0 and 1 of the raw beat
    input kd_ll_meta_t                  i_ll_meta2,   // window copy, a cycle after raw beat 2
    input logic                         i_crc_valid,
    input logic        [          31:0] i_crc_calc,
    input logic        [          31:0] i_crc_rcvd,

    // decoder status and CRC correction term
    input logic                           i_status_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Error list and lane hits feed the CRC term and the lane counters
    input kd_dec_status_t                 i_status,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           i_fix_valid,
    input logic           [         31:0] i_fix_delta,
    input logic           [RX_SLOT_W-1:0] i_fix_slot,
    input logic                           i_next_valid,    // a term comes in the next cycle
    input logic           [RX_SLOT_W-1:0] i_next_slot,

    // corrected beats
    input logic                      i_beat_valid,
    input kd_beat_t                  i_beat,
    input logic     [BEAT_IDX_W-1:0] i_beat_idx,
    input logic     [ RX_SLOT_W-1:0] i_beat_slot,

    // per-slot results for the in-order path
    output logic    [RX_SLOTS-1:0]      o_slot_known,
    output kd_fec_e [RX_SLOTS-1:0]      o_slot_fec,
    output logic    [RX_SLOTS-1:0][7:0] o_slot_flit_num,
    output logic    [RX_SLOTS-1:0]      o_slot_done,
    output logic    [RX_SLOTS-1:0]      o_slot_pass,

    // LL verdicts and final copies
    output logic                          o_vd_valid,
    output logic           [LL_IDX_W-1:0] o_vd_index,
    output logic           [LL_TAG_W-1:0] o_vd_tag,
    output kd_llv_reason_e                o_vd_reason,
    output logic                          o_vd2_valid,
    output logic           [LL_IDX_W-1:0] o_vd2_index,
    output logic           [LL_TAG_W-1:0] o_vd2_tag,
    output kd_llv_reason_e                o_vd2_reason,
    output logic                          o_fc_valid,
    input  logic                          i_fc_ready,
    output logic                          o_fc_hidden,
    output logic           [LL_IDX_W-1:0] o_fc_index,
    output logic           [LL_TAG_W-1:0] o_fc_tag,
    output logic           [LL_LEN_W-1:0] o_fc_len,
    output logic           [    LL_W-1:0] o_fc_data,

    // events
    output logic       o_evt_crc_fail,
    output logic       o_evt_uncorr,
    output logic [4:0] o_evt_corr_symbols,
    output logic       o_evt_ll_poison,
    output logic       o_idle,
    output logic       o_drained
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(FLIT_BEATS - 1);
  localparam int unsigned FC_W = RX_SLOT_W + 1 + LL_TAG_W + LL_LEN_W + LL_W;
  localparam int unsigned WIN_FIRST_BYTE = SPLIT_WORD * 4;
  localparam int unsigned WIN_LAST_BYTE = WIN_FIRST_BYTE + BEAT_BYTES - 1;
  localparam int unsigned FC_DEPTH = 8;
  localparam int unsigned WINDOW_IDX_W = $clog2(LL_WINDOW);

  typedef logic [RX_SLOT_W-1:0] slot_t;

  // Header bits [2:0]
  typedef struct packed {
    logic          ll;
    kd_flit_type_e ftype;
  } hdr_low_t;

  // SLOT TABLE
  logic [RX_SLOTS-1:0] crc_seen_r;
  logic [RX_SLOTS-1:0] status_seen_r;
  logic [RX_SLOTS-1:0] done_r;
  logic [RX_SLOTS-1:0] pass_r;
  logic [RX_SLOTS-1:0] uncorr_r;
  logic [RX_SLOTS-1:0] touched_r;
  logic [31:0] crc_diff_r[RX_SLOTS];  // calculated ^ received
  kd_ll_meta_t ll_r[RX_SLOTS];
  kd_fec_e fec_r[RX_SLOTS];
  logic [7:0] flit_num_r[RX_SLOTS];
  hdr_low_t raw_hdr_r[RX_SLOTS];
  hdr_low_t hdr_r[RX_SLOTS];  // corrected
  kd_ll_num_t number_r[RX_SLOTS];  // raw from beat 0, corrected at the status
  logic [RX_SLOTS-1:0] refused_r;  // repeat or stale, final copy dropped
  logic [RX_SLOTS-1:0] stale_r;  // flit of the previous link, not joined at link-up
  // LL window of an x8 flit: raw words 32 and 33, corrected at the status
  logic [RX_SLOTS-1:0] x8_r;
  logic [63:0] win_r[RX_SLOTS];
  kd_ll_meta_t ll2_r[RX_SLOTS];
  logic [RX_SLOTS-1:0] win_touched_r;  // a correction in byte 0 or in beat 2
  logic [RX_SLOTS-1:0] refused2_r;
  logic meta2_due_r;
  slot_t meta2_slot_r;

  // Drain markers
  logic [RX_SLOTS-1:0] live_r;  // raw beat 0 taken, not yet retired
  logic [RX_SLOTS-1:0] live_nxt;
  logic [RX_SLOTS-1:0] beat0_out_r;  // corrected beat 0 has left the decoder
  logic [RX_SLOTS-1:0] fc_held_r;  // beat 0 waits in the final copy queue
  logic [RX_SLOTS-1:0] fc_held2_r;  // the same for the window
  logic [RX_SLOTS-1:0] beat2_out_r;
  logic [RX_SLOTS-1:0] old_r;  // live at a link-down
  logic [RX_SLOTS-1:0] retire;
  logic [RX_SLOTS-1:0] joining;
  logic cut;

  // Delivered message numbers: the highest, and a map of it and the 31 below
  typedef struct packed {
    logic                 valid;
    kd_ll_num_t           high;
    logic [LL_WINDOW-1:0] map;
  } window_t;

  window_t window_r;
  window_t window_mid;  // after the beat 0 check
  window_t window_nxt;

  slot_t raw_slot_r;
  slot_t crc_slot_r;
  logic raw_open_r;  // raw beat 0 taken, last beat not yet

  logic raw_take;
  logic raw_last;
  logic alloc;
  logic [31:0] crc_diff_in;

  // Table entry of the next term, read a cycle ahead
  typedef struct packed {
    logic crc_seen;
    logic [31:0] crc_diff;
    logic uncorr;
    logic touched;
    kd_ll_meta_t ll;
    hdr_low_t hdr;
    kd_ll_num_t number;
    logic stale;
    logic x8;
    logic [63:0] win;
    kd_ll_meta_t ll2;
    logic win_touched;
  } entry_t;
  entry_t next_entry;
  entry_t join_entry_r;
  logic next_crc_here;
  logic [RX_SLOTS-1:0] stale_nxt;

  // Join
  logic fix_crc_here;
  logic join_valid;
  slot_t join_slot;
  logic [31:0] join_crc_diff;
  logic join_uncorr;
  logic join_touched;
  kd_ll_meta_t join_ll;
  logic join_pass;
  hdr_low_t join_hdr;
  logic join_has_ll;  // corrected header carries an LL message
  kd_ll_num_t join_number;
  logic join_repeat;
  logic join_stale;
  logic join_deliver;
  kd_llv_reason_e join_reason;
  logic [7:0] status_hdr_flip;
  kd_ll_num_t status_number_flip;
  hdr_low_t status_hdr;
  logic [63:0] status_win_flip;
  logic status_win_touched;
  // window join
  logic join_has_win;
  kd_seg_hdr_t join_win_hdr;
  // verilator lint_off UNUSEDSIGNAL
  // The tag of the corrected window is not needed: the final copy carries its own
  kd_ll_desc_t join_win_desc;
  // verilator lint_on UNUSEDSIGNAL
  kd_ll_num_t join_number2;
  logic join_repeat2;
  logic join_deliver2;
  kd_llv_reason_e join_reason2;
  kd_ll_meta_t join_ll2;

  // Event registers
  logic evt_crc_fail_r;
  logic evt_uncorr_r;
  logic [4:0] evt_corr_symbols_r;
  logic evt_ll_poison_r;
  logic [1:0] hidden_owed_r;
  logic [1:0] hidden_owed_nxt;
  logic vd_poison;

  // Final copy queue
  // verilator lint_off UNUSEDSIGNAL
  // Only the type, the LL bit and the descriptor fields matter here
  kd_hdr_t beat_hdr;
  kd_ll_desc_t beat_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic fc_push;
  logic fc_push0;
  logic fc_push2;
  kd_seg_hdr_t beat_win_hdr;
  logic [FC_W-1:0] fc_push_data;
  logic [FC_W-1:0] fc_head;
  logic fc_full;
  logic fc_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FC_DEPTH+1)-1:0] fc_count;  // occupancy is not needed
  // verilator lint_on UNUSEDSIGNAL
  slot_t fc_head_slot;
  logic fc_head_ready;
  logic fc_wanted;
  logic fc_pop;
  logic fc_hidden_taken;

  // RAW FLIT SLOTS
  // The decoder gives complete flits consecutive slots, so counting complete raw
  // flits and CRC results reproduces its slot numbers without a side channel.
  // Like the decoder, a beat that comes with the abort is taken only when it is
  // the last beat of its flit.
  assign raw_last = i_raw_valid && (i_raw_idx == LAST_BEAT);
  assign raw_take = i_raw_valid && (!i_abort || raw_last);
  assign alloc = raw_take && (i_raw_idx == '0);
  assign crc_diff_in = i_crc_calc ^ i_crc_rcvd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_slot_r   <= '0;
      crc_slot_r   <= '0;
      raw_open_r   <= 1'b0;
      meta2_due_r  <= 1'b0;
      meta2_slot_r <= '0;
    end else begin
      meta2_due_r  <= raw_take && (i_raw_idx == BEAT_IDX_W'(WIN_BEAT));
      meta2_slot_r <= raw_slot_r;
      if (raw_last) raw_slot_r <= raw_slot_r + 1'b1;
      if (i_crc_valid) crc_slot_r <= crc_slot_r + 1'b1;
      if (raw_last || i_abort) raw_open_r <= 1'b0;
      else if (alloc) raw_open_r <= 1'b1;
    end
  end

  // NEXT TERM ENTRY
  // The slot select of the tables fans out over every entry, too slow ahead of the verdict in the
  // cycle of the term. The entry is read a cycle early with the slot of the next term, and a CRC
  // or link-up mark written to it in that cycle is forwarded. Every other field is written at the
  // latest with the status of the flit, which comes before that cycle.
  assign next_crc_here = i_crc_valid && (crc_slot_r == i_next_slot);

  function automatic entry_t table_entry(slot_t slot);
    entry_t entry;
    entry.crc_seen    = crc_seen_r[slot];
    entry.crc_diff    = crc_diff_r[slot];
    entry.uncorr      = uncorr_r[slot];
    entry.touched     = touched_r[slot];
    entry.ll          = ll_r[slot];
    entry.hdr         = hdr_r[slot];
    entry.number      = number_r[slot];
    entry.stale       = stale_r[slot];
    entry.x8          = x8_r[slot];
    entry.win         = win_r[slot];
    entry.ll2         = ll2_r[slot];
    entry.win_touched = win_touched_r[slot];
    return entry;
  endfunction

  always_comb begin
    next_entry = table_entry(i_next_slot);
    next_entry.crc_seen = next_entry.crc_seen || next_crc_here;
    if (next_crc_here) next_entry.crc_diff = crc_diff_in;
    next_entry.stale = stale_nxt[i_next_slot];
  end

  always_ff @(posedge i_clk) begin
    if (i_next_valid) join_entry_r <= next_entry;
  end

  // JOIN
  // The raw CRC leaves one cycle after the last raw beat and the term at least
  // two cycles after a status that follows that beat, so the CRC is always
  // there, at the latest in the same cycle.
  assign fix_crc_here = crc_seen_r[i_fix_slot] || (i_crc_valid && (crc_slot_r == i_fix_slot));
  assign join_valid = i_fix_valid;
  assign join_slot = i_fix_slot;
  assign join_crc_diff = join_entry_r.crc_seen ? join_entry_r.crc_diff : crc_diff_in;
  assign join_uncorr = join_entry_r.uncorr;
  assign join_touched = join_entry_r.touched;
  assign join_ll = join_entry_r.ll;

  // HEADER AND NUMBER CORRECTION
  // The status error list corrects byte 0 of the raw header and bytes 6 and 7 of the message
  // number, so both are known at the join even when the corrected beat 0 is still held behind an
  // older flit.
  always_comb begin
    status_hdr_flip = '0;
    status_number_flip = '0;
    status_win_flip = '0;
    status_win_touched = 1'b0;
    for (int e = 0; e < MAX_ERRS; e++) begin
      if (i_status.errs[e].valid && ((i_status.errs[e].pos == 8'd0) ||
          ((i_status.errs[e].pos >= 8'(WIN_FIRST_BYTE)) && (i_status.errs[e].pos <= 8'(WIN_LAST_BYTE)))))
        status_win_touched = 1'b1;
      for (int k = 0; k < 8; k++) begin
        if (i_status.errs[e].valid && (i_status.errs[e].pos == 8'(WIN_FIRST_BYTE + k)))
          status_win_flip[8*k+:8] = status_win_flip[8*k+:8] ^ i_status.errs[e].value;
      end
      if (i_status.errs[e].valid && (i_status.errs[e].pos == 8'd0))
        status_hdr_flip = status_hdr_flip ^ i_status.errs[e].value;
      if (i_status.errs[e].valid && (i_status.errs[e].pos == 8'd6))
        status_number_flip[7:0] = status_number_flip[7:0] ^ i_status.errs[e].value;
      if (i_status.errs[e].valid && (i_status.errs[e].pos == 8'd7))
        status_number_flip[15:8] = status_number_flip[15:8] ^ i_status.errs[e].value;
    end
    status_hdr = raw_hdr_r[i_status.slot] ^ hdr_low_t'(status_hdr_flip[$bits(hdr_low_t)-1:0]);
  end

  // WINDOW RULE
  // A number less than 32 behind H marks its bit. Any other number becomes H, and the map moves up by
  // the distance, or restarts when the number is 32 or more away in either direction.
  function automatic logic window_holds(window_t window, kd_ll_num_t number);
    kd_ll_num_t behind;
    behind = window.high - number;
    return window.valid && (behind < kd_ll_num_t'(LL_WINDOW)) && window.map[behind[WINDOW_IDX_W-1:0]];
  endfunction

  function automatic window_t window_deliver(window_t window, kd_ll_num_t number);
    kd_ll_num_t behind;
    kd_ll_num_t ahead;
    window_t result;
    behind = window.high - number;
    ahead = number - window.high;
    result = window;
    result.valid = 1'b1;
    if (window.valid && (behind < kd_ll_num_t'(LL_WINDOW))) begin
      result.map[behind[WINDOW_IDX_W-1:0]] = 1'b1;
    end else begin
      result.high = number;
      if (window.valid && (ahead < kd_ll_num_t'(LL_WINDOW)))
        result.map = (window.map << ahead[WINDOW_IDX_W-1:0]) | LL_WINDOW'(1);
      else result.map = LL_WINDOW'(1);
    end
    return result;
  endfunction

  // VERDICT
  // A message number already in the window is a repeat: the flit was read twice whole. A flit of the
  // previous link joined after link-up is refused, because its number belongs to the old window.
  assign join_pass = !join_uncorr && ((join_crc_diff ^ i_fix_delta) == '0);
  assign join_hdr = join_entry_r.hdr;
  assign join_has_ll = join_hdr.ll && (join_hdr.ftype != FT_CONTROL);
  assign join_number = join_entry_r.number;
  assign join_repeat = join_has_ll && window_holds(window_r, join_number);
  assign join_stale = join_entry_r.stale;
  assign join_deliver = join_valid && join_pass && join_has_ll && !join_repeat && !join_stale;

  always_comb begin
    if (!join_pass) join_reason = LLV_BAD;
    else if (join_repeat || join_stale) join_reason = LLV_ABORTED;
    else if (join_touched) join_reason = LLV_CORRECTED;
    else join_reason = LLV_COMMIT;
  end

  // DELIVERED WINDOW
  // Read and written in the cycle of the join, so the next verdict sees this one. The message of an
  // x8 window is checked after the one of beat 0, against the window that check left.
  assign window_mid = join_deliver ? window_deliver(window_r, join_number) : window_r;

  assign join_ll2 = join_entry_r.ll2;
  assign join_win_hdr = join_entry_r.win[31:0];
  assign join_win_desc = join_entry_r.win[63:32];
  // The corrected window must pass the checks of the tap, or stream data that looks like a window
  // in a type 1 flit would be delivered as a message
  assign join_has_win = join_entry_r.x8 && (join_hdr.ftype != FT_PAYLOAD) &&
      (join_win_hdr == LL_WIN_HDR) && (join_win_desc.rsvd == '0) && (join_win_desc.length != '0) &&
      (join_win_desc.length <= LL_LEN_W'(LL_BYTES));
  assign join_number2 = join_win_desc.number;
  assign join_repeat2 = join_has_win && window_holds(window_mid, join_number2);
  assign join_deliver2 = join_valid && join_pass && join_has_win && !join_repeat2 && !join_stale;

  always_comb begin
    if (!join_pass) join_reason2 = LLV_BAD;
    else if (join_repeat2 || join_stale) join_reason2 = LLV_ABORTED;
    else if (join_entry_r.win_touched) join_reason2 = LLV_CORRECTED;
    else join_reason2 = LLV_COMMIT;
  end

  assign window_nxt = join_deliver2 ? window_deliver(window_mid, join_number2) : window_mid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) window_r <= '0;
    else window_r <= window_nxt;
  end

  // TABLE FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_seen_r    <= '0;
      status_seen_r <= '0;
      done_r        <= '0;
    end else begin
      if (i_crc_valid) crc_seen_r[crc_slot_r] <= 1'b1;
      if (i_status_valid) status_seen_r[i_status.slot] <= 1'b1;
      if (join_valid) done_r[join_slot] <= 1'b1;
      if (alloc) begin
        crc_seen_r[raw_slot_r]    <= 1'b0;
        status_seen_r[raw_slot_r] <= 1'b0;
        done_r[raw_slot_r]        <= 1'b0;
      end
    end
  end

  // TABLE DATA
  always_ff @(posedge i_clk) begin
    if (i_crc_valid) crc_diff_r[crc_slot_r] <= crc_diff_in;
    if (alloc) begin
      raw_hdr_r[raw_slot_r] <= hdr_low_t'(i_raw_hdr[$bits(hdr_low_t)-1:0]);
      number_r[raw_slot_r]  <= i_raw_desc.number;
      x8_r[raw_slot_r]      <= (i_raw_width == WIDTH_X8);
      win_r[raw_slot_r]     <= '0;
      ll2_r[raw_slot_r]     <= '0;
    end
    if (raw_take && (i_raw_idx == BEAT_IDX_W'(WIN_BEAT))) win_r[raw_slot_r] <= i_raw_low;
    if (meta2_due_r) ll2_r[meta2_slot_r] <= i_ll_meta2;
    if (join_valid) begin
      pass_r[join_slot]    <= join_pass;
      refused_r[join_slot]  <= join_repeat || join_stale;
      refused2_r[join_slot] <= join_repeat2 || join_stale;
    end
    if (i_status_valid) begin
      hdr_r[i_status.slot]         <= status_hdr;
      win_r[i_status.slot]         <= win_r[i_status.slot] ^ status_win_flip;
      win_touched_r[i_status.slot] <= status_win_touched;
      number_r[i_status.slot]      <= number_r[i_status.slot] ^ status_number_flip;
      uncorr_r[i_status.slot]      <= i_status.uncorrectable;
      touched_r[i_status.slot]     <= i_status.beat0_touched;
      ll_r[i_status.slot]          <= i_status.ll;
      fec_r[i_status.slot]         <= i_status.fec;
      flit_num_r[i_status.slot]    <= i_status.flit_num;
    end
  end

  for (genvar s = 0; s < RX_SLOTS; s++) begin : g_slot_out
    assign o_slot_fec[s]      = fec_r[s];
    assign o_slot_flit_num[s] = flit_num_r[s];
  end

  assign o_slot_known = status_seen_r;
  assign o_slot_done = done_r;
  assign o_slot_pass = pass_r;

  // VERDICT OUTPUT
  // The verdict leaves in the cycle the CRC term arrives, without a register,
  // to keep the two-cycle budget from status to verdict.
  assign o_vd_valid = join_valid && join_ll.emitted;
  assign o_vd_index = join_ll.index;
  assign o_vd_tag = join_ll.tag;
  assign o_vd_reason = join_reason;
  assign o_vd2_valid = join_valid && join_ll2.emitted;
  assign o_vd2_index = join_ll2.index;
  assign o_vd2_tag = join_ll2.tag;
  assign o_vd2_reason = join_reason2;

  // FINAL COPIES
  // Corrected beat 0 of every LL-bearing flit is queued; the head waits until
  // its slot's verdict has left (done is set the cycle after), then goes out
  // or is dropped.
  // Corrected beat 2 of an x8 flit with a window is queued the same way, after the beat 0 of its
  // flit. The corrected type of the flit is in the table by then.
  assign beat_hdr = kd_hdr_t'(i_beat[31:0]);
  assign beat_win_hdr = kd_seg_hdr_t'(i_beat[31:0]);
  assign beat_desc = kd_ll_desc_t'(i_beat[63:32]);
  assign fc_push0 = i_beat_valid && (i_beat_idx == '0) && beat_hdr.ll && (beat_hdr.ftype != FT_CONTROL);
  assign fc_push2 = i_beat_valid && (i_beat_idx == BEAT_IDX_W'(WIN_BEAT)) && x8_r[i_beat_slot] &&
      (hdr_r[i_beat_slot].ftype != FT_PAYLOAD) && (beat_win_hdr == LL_WIN_HDR) &&
      (beat_desc.rsvd == '0) && (beat_desc.length != '0) && (beat_desc.length <= LL_LEN_W'(LL_BYTES));
  assign fc_push = fc_push0 || fc_push2;
  assign fc_push_data = {i_beat_slot, fc_push2, beat_desc.tag, beat_desc.length, i_beat[64+:LL_W]};

  kd_fifo #(
      .WIDTH(FC_W),
      .DEPTH(FC_DEPTH)
  ) u_fc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (fc_push),
      .i_data (fc_push_data),
      .o_full (fc_full),
      .i_pop  (fc_pop),
      .o_data (fc_head),
      .o_empty(fc_empty),
      .o_count(fc_count)
  );

  logic fc_head_win;

  assign fc_head_slot = fc_head[FC_W-1-:RX_SLOT_W];
  assign fc_head_win = fc_head[FC_W-1-RX_SLOT_W];
  assign fc_head_ready = !fc_empty && done_r[fc_head_slot];
  assign fc_wanted = pass_r[fc_head_slot] && (fc_head_win ?
      (win_touched_r[fc_head_slot] && !refused2_r[fc_head_slot]) :
      (touched_r[fc_head_slot] && !refused_r[fc_head_slot]));
  assign fc_pop = fc_head_ready && (!fc_wanted || i_fc_ready);

  assign o_fc_valid = fc_head_ready && fc_wanted;
  assign o_fc_hidden = fc_head_win ? !ll2_r[fc_head_slot].emitted : !ll_r[fc_head_slot].emitted;
  assign o_fc_index = fc_head_win ? ll2_r[fc_head_slot].index : ll_r[fc_head_slot].index;
  assign o_fc_tag = fc_head[LL_LEN_W+LL_W+:LL_TAG_W];
  assign o_fc_len = fc_head[LL_W+:LL_LEN_W];
  assign o_fc_data = fc_head[LL_W-1:0];

  // EVENTS
  // A hidden message's poison verdict is issued by the LL port; it is counted
  // here, one cycle later when a verdict poison takes the event line.
  assign vd_poison = (o_vd_valid && (join_reason != LLV_COMMIT)) ||
      (o_vd2_valid && (join_reason2 != LLV_COMMIT));
  assign fc_hidden_taken = o_fc_valid && i_fc_ready && o_fc_hidden;

  always_comb begin
    hidden_owed_nxt = hidden_owed_r + 2'(fc_hidden_taken);
    if (!vd_poison && (hidden_owed_nxt != '0)) hidden_owed_nxt = hidden_owed_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_crc_fail_r     <= 1'b0;
      evt_uncorr_r       <= 1'b0;
      evt_corr_symbols_r <= '0;
      evt_ll_poison_r    <= 1'b0;
      hidden_owed_r      <= '0;
    end else begin
      evt_crc_fail_r     <= join_valid && !join_uncorr && !join_pass;
      evt_uncorr_r       <= i_status_valid && i_status.uncorrectable;
      evt_corr_symbols_r <= (i_status_valid && i_status.corrected) ? i_status.err_count : '0;
      evt_ll_poison_r    <= vd_poison || ((hidden_owed_r + 2'(fc_hidden_taken)) != '0);
      hidden_owed_r      <= hidden_owed_nxt;
    end
  end

  assign o_evt_crc_fail = evt_crc_fail_r;
  assign o_evt_uncorr = evt_uncorr_r;
  assign o_evt_corr_symbols = evt_corr_symbols_r;
  assign o_evt_ll_poison = evt_ll_poison_r;

  // IDLE
  // A raw flit is owed a verdict from its beat 0 until its term has been joined.
  assign o_idle = !raw_open_r && !i_crc_valid && ((crc_seen_r & ~done_r) == '0) && fc_empty;

  // DRAIN MARKERS
  // A slot retires once it is joined, its corrected beat 0 has passed and the final copy queue
  // no longer holds it. Slots live at a link-down are marked, and the link-down is drained when
  // the last marked slot retires, whatever flits arrive after a quick link-up.
  assign cut = i_abort && raw_open_r && !raw_last;
  // A flit read at x8 keeps its four beats through the decoder and is retired after its beat 2. A short
  // idle flit at x16 has no beat 2.
  assign retire = live_r & done_r & beat0_out_r & (beat2_out_r | ~x8_r) & ~fc_held_r & ~fc_held2_r;

  always_comb begin
    live_nxt = live_r & ~retire;
    if (cut) live_nxt[raw_slot_r] = 1'b0;
    if (alloc) live_nxt[raw_slot_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      beat0_out_r <= '0;
      beat2_out_r <= '0;
      fc_held_r   <= '0;
      fc_held2_r  <= '0;
      old_r       <= '0;
    end else begin
      live_r <= live_nxt;
      old_r  <= live_nxt & (old_r | {RX_SLOTS{i_link_down}});
      if (alloc) begin
        beat0_out_r[raw_slot_r] <= 1'b0;
        beat2_out_r[raw_slot_r] <= 1'b0;
      end
      if (i_beat_valid && (i_beat_idx == '0)) beat0_out_r[i_beat_slot] <= 1'b1;
      if (i_beat_valid && (i_beat_idx == BEAT_IDX_W'(WIN_BEAT))) beat2_out_r[i_beat_slot] <= 1'b1;
      if (fc_pop && !fc_head_win) fc_held_r[fc_head_slot] <= 1'b0;
      if (fc_pop && fc_head_win) fc_held2_r[fc_head_slot] <= 1'b0;
      if (fc_push0) fc_held_r[i_beat_slot] <= 1'b1;
      if (fc_push2) fc_held2_r[i_beat_slot] <= 1'b1;
    end
  end

  assign o_drained = (old_r == '0);

  // STALE SLOTS
  // Link-up marks every slot that holds a flit not yet joined. A join in the cycle of the link-up
  // still reads the old window and is not marked.
  always_comb begin
    joining = '0;
    joining[join_slot] = join_valid;
  end

  always_comb begin
    stale_nxt = stale_r;
    if (i_init) stale_nxt = stale_r | (live_r & ~done_r & ~joining);
    if (alloc) stale_nxt[raw_slot_r] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      stale_r <= stale_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The early slot is the slot of the term, and the entry read with it still matches the tables
  logic   next_valid_r;
  slot_t  next_slot_r;
  entry_t fix_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_valid_r <= 1'b0;
    else next_valid_r <= i_next_valid;
    next_slot_r <= i_next_slot;
  end

  always_comb begin
    fix_entry = table_entry(i_fix_slot);
    if (!fix_entry.crc_seen) fix_entry.crc_diff = join_entry_r.crc_diff;
  end

  a_next_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fix_valid |-> next_valid_r && (next_slot_r == i_fix_slot));
  a_next_after_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_next_valid |-> status_seen_r[i_next_slot]);
  a_next_entry_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fix_valid |-> join_entry_r == fix_entry);
  // Status arrives before any corrected beat and before its CRC term
  a_beat_after_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (status_seen_r[i_beat_slot] ||
                        (i_status_valid && (i_status.slot == i_beat_slot))));
  a_term_after_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fix_valid |-> status_seen_r[i_fix_slot]);
  a_term_after_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fix_valid |-> fix_crc_here);
  // One status, one CRC and one term per slot
  a_one_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_valid |-> !status_seen_r[i_status.slot]);
  a_one_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_valid |-> !crc_seen_r[crc_slot_r]);
  a_one_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fix_valid |-> !done_r[i_fix_slot]);
  // A slot is reused only after its flit has been joined
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> (!status_seen_r[raw_slot_r] || done_r[raw_slot_r]));
  // The outcome of a slot is read until its final copy leaves, so the copy must be gone, and the
  // whole slot retired at the latest in this cycle, before the next flit takes the slot
  a_reuse_after_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> !fc_held_r[raw_slot_r] && !fc_held2_r[raw_slot_r]);
  a_reuse_after_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> !live_r[raw_slot_r] || retire[raw_slot_r]);
  a_fc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fc_push |-> !fc_full);
  a_fc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fc_valid && !i_fc_ready) |=> (o_fc_valid && $stable(
      o_fc_tag
  ) && $stable(
      o_fc_index
  )));
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_vd_valid && !o_fc_valid);
  // A marked slot is live, and no slot is marked while the link is up unless it was live before
  a_old_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (old_r & ~live_r) == '0);
  a_old_no_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc && !i_link_down) |=> !old_r[$past(
      raw_slot_r
  )]);
  a_hidden_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hidden_owed_r != 2'd3);
  // H itself is always marked, and the window is empty after link-up
  a_window_high_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_r.valid |-> window_r.map[0]);
  a_window_empty_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !window_r.valid |-> window_r.map == '0);
  // The link-up clear wins over the window write of a join in the same cycle
  a_window_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |=> window_r == '0);
  // A delivery leaves its number in the window, and nothing else changes it. The window message of
  // the same flit can restart the window past the number of beat 0.
  kd_ll_num_t last_number_r;
  kd_ll_num_t last_behind;
  always_ff @(posedge i_clk) last_number_r <= join_number;
  assign last_behind = window_r.high - last_number_r;
  a_window_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (join_deliver && !join_deliver2 && !i_init) |=> window_r.valid &&
      (last_behind < kd_ll_num_t'(LL_WINDOW)) &&
      window_r.map[last_behind[WINDOW_IDX_W-1:0]]);
  kd_ll_num_t last_number2_r;
  kd_ll_num_t last_behind2;
  always_ff @(posedge i_clk) last_number2_r <= join_number2;
  assign last_behind2 = window_r.high - last_number2_r;
  a_window_delivered2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (join_deliver2 && !i_init) |=> window_r.valid && (last_behind2 < kd_ll_num_t'(LL_WINDOW)) &&
      window_r.map[last_behind2[WINDOW_IDX_W-1:0]]);
  a_window_only_on_delivery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!join_deliver && !join_deliver2 && !i_init) |=> $stable(
      window_r
  ));
  // A flit of the previous link is never delivered
  a_stale_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (join_valid && join_stale) |-> !join_deliver && !join_deliver2 &&
      (!join_pass || ((join_reason == LLV_ABORTED) && (join_reason2 == LLV_ABORTED))));
`endif

endmodule
