// Unit testbench of the transmit link layer with a go-back-N peer: acks, NAKs, replays and retrains.
module tb_link_tx_retry;
  import kd_pkg::*;
  import kd_ltx_pkg::*;

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned WATCHDOG = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT SIGNALS
  logic tx_en;
  logic init;
  logic abort;
  logic link_down;
  kd_mode_t mode;
  logic sw_req;
  kd_mode_t sw_mode;
  logic sw_done;
  kd_mode_t tx_mode;
  logic retrain_req;
  logic [31:0] wrr_weights;
  logic [15:0] replay_timeout;
  logic [7:0] replay_limit;
  logic evt_replay;
  logic evt_bad_ack;

  logic [NC-1:0] cls_valid;
  logic [NC-1:0] cls_ready;
  kd_line_t [NC-1:0] cls_line;

  logic ll_valid;
  logic [LL_W-1:0] ll_data;
  logic [LL_TAG_W-1:0] ll_tag;
  logic [LL_LEN_W-1:0] ll_len;
  logic ll_take;
  logic ll_block;
  logic ll_drop;

  logic peer_ack_valid;
  logic [ACK_W-1:0] peer_ack;
  logic peer_nak;
  logic peer_credit_valid;
  logic [2:0] peer_credit_class;
  logic [CREDIT_W-1:0] peer_credit_count;
  kd_seq_t local_ack;
  logic local_ack_valid;
  logic nak_pending;
  logic nak_sent;
  logic [NC-1:0][CREDIT_W-1:0] freed_count;

  logic beat_valid;
  kd_beat_t beat;
  logic [1:0] beat_idx;
  kd_fec_e fec;
  kd_width_e width;

  kd_link_tx u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_tx_en            (tx_en),
      .i_init             (init),
      .i_abort            (abort),
      .i_link_down        (link_down),
      .i_mode             (mode),
      .i_sw_req           (sw_req),
      .i_sw_mode          (sw_mode),
      .o_sw_done          (sw_done),
      .o_tx_mode          (tx_mode),
      .o_retrain_req      (retrain_req),
      .i_wrr_weights      (wrr_weights),
      .i_replay_timeout   (replay_timeout),
      .i_replay_limit     (replay_limit),
      .o_evt_replay       (evt_replay),
      .o_evt_bad_ack      (evt_bad_ack),
      .i_cls_valid        (cls_valid),
      .o_cls_ready        (cls_ready),
      .i_cls_line         (cls_line),
      .i_ll_valid         (ll_valid),
      .i_ll_data          (ll_data),
      .i_ll_tag           (ll_tag),
      .i_ll_len           (ll_len),
      .o_ll_take          (ll_take),
      .o_ll_block         (ll_block),
      .o_ll_drop          (ll_drop),
      .i_peer_ack_valid   (peer_ack_valid),
      .i_peer_ack         (peer_ack),
      .i_peer_nak         (peer_nak),
      .i_peer_credit_valid(peer_credit_valid),
      .i_peer_credit_class(peer_credit_class),
      .i_peer_credit_count(peer_credit_count),
      .i_local_ack        (local_ack),
      .i_local_ack_valid  (local_ack_valid),
      .i_nak_pending      (nak_pending),
      .o_nak_sent         (nak_sent),
      .i_freed_count      (freed_count),
      .o_beat_valid       (beat_valid),
      .o_beat             (beat),
      .o_beat_idx         (beat_idx),
      .o_fec              (fec),
      .o_width            (width)
  );

  logic [NC-1:0] queue_empty;

  for (genvar c = 0; c < NC; c++) begin : g_queue
    assign queue_empty[c] = (u_dut.g_class[c].u_msgq.count_r == '0);
  end

  // CONFIGURATION
  int seed;
  int errors = 0;
  int cycle = 0;
  logic [NC-1:0] cls_on;
  int msg_min[NC];
  int msg_max[NC];
  int gap_pct;
  int ll_pct;
  int corrupt_permille;  // flits lost on the way to the peer
  int lose_permille;  // peer headers lost on the way back
  int chan_delay;  // cycles each way
  bit headers_off;  // every peer header is lost
  bit lose_next_nak;  // the next peer header carrying a NAK is lost
  bit drop_controls;  // control flits are lost
  bit peer_mode_check;  // flits in a mode other than the peer's fail
  kd_mode_t peer_mode;
  int nak_in_replay = 0;
  int ack_passed_pointer = 0;
  int corrupt_idle_next;
  bit quiet;
  int free_delay;
  bit chan_cut;  // the link is down: nothing reaches the peer and no header comes back
  int inject_q;  // peer header driven next cycle: 1 the first, 2 the second of an init check
  logic [ACK_W-1:0] inject_ack[2];

  function automatic void fail(string msg);
    $display("TEST FAILED cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  function automatic logic [7:0] msg_byte(int c, int m, int k);
    logic [31:0] x;
    x = 32'(c) * 32'h9E37_79B9 ^ 32'(m) * 32'h85EB_CA6B ^ 32'(k) * 32'hC2B2_AE35;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    return x[23:16];
  endfunction

  function automatic int seq_dist(kd_seq_t a, kd_seq_t b);
    return int'(kd_seq_t'(a - b));
  endfunction

  // SOURCES
  int src_msg[NC];
  int src_len[NC];
  int src_off[NC];
  int exp_len[NC] [$];

  task automatic src_new_msg(int c);
    src_len[c] = msg_min[c] + ($urandom % (msg_max[c] - msg_min[c] + 1));
    src_off[c] = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cls_valid <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        // the bridge withdraws its line at link-down and starts the next message afresh
        if (link_down) begin
          cls_valid[c] <= 1'b0;
          if (src_off[c] != 0) begin
            src_msg[c]++;
            src_new_msg(c);
          end
          continue;
        end
        if (cls_valid[c] && cls_ready[c]) begin
          if (src_off[c] == 0) exp_len[c].push_back(src_len[c]);
          src_off[c] = src_off[c] + 64;
          if (src_off[c] >= src_len[c]) begin
            src_msg[c]++;
            src_new_msg(c);
          end
          cls_valid[c] <= 1'b0;
        end
        if (!cls_valid[c] || (cls_valid[c] && cls_ready[c])) begin
          if (cls_on[c] && !(quiet && src_off[c] == 0) && ($urandom % 100) >= gap_pct) begin
            kd_line_t l;
            int n;
            l = '0;
            n = src_len[c] - src_off[c];
            if (n > 64) n = 64;
            l.som   = (src_off[c] == 0);
            l.eom   = (src_off[c] + 64 >= src_len[c]);
            l.bytes = 6'(n - 1);
            for (int k = 0; k < 64; k++)
            l.data[8*k+:8] = (k < n) ? msg_byte(c, src_msg[c], src_off[c] + k) : 8'h00;
            cls_line[c]  <= l;
            cls_valid[c] <= 1'b1;
          end
        end
      end
    end
  end

  // LL SOURCE
  logic [LL_TAG_W-1:0] ll_next_tag;
  int ll_valid_since;
  int ll_wait_max = 0;
  int ll_wait_max_x8 = 0;
  int ll_tag_q[$];
  logic [LL_W-1:0] ll_data_q[$];
  int ll_len_q[$];
  int ll_take_cycle_q[$];
  bit ll_win_q[$];  // taken for the window of an x8 flit
  int beat0_out_cycle;
  int ll_held_kept = 0;  // window messages that an abort stopped in the packer
  int ll_drop_count = 0;
  logic ll_wait_down;  // the link went down while the message waited

  // MESSAGE NUMBERS
  // Every placed message takes the next number, from 0 at link-up. A message lost in a cut flit keeps
  // its number, so the numbers sent skip it, and a held window message is sent again with its own.
  kd_ll_num_t ll_number;
  kd_ll_num_t ll_num_q[$];
  int ll_numbers_checked = 0;
  int ll_numbers_skipped = 0;
  int ll_number_wraps = 0;  // a number 0 sent after 65535
  int ll_wrap_in_flit = 0;  // 65535 in beat 0 and 0 in the window of one flit
  int ll_first_after_init = 0;  // number 0 sent as the first message after an init
  bit ll_since_init;  // no message sent since the last init
  kd_ll_num_t ll_last_sent;
  int ll_odd_pairs;  // x8 flits in a row with messages in both positions, an odd number in beat 0

  always @(posedge clk) begin
    if (!rst_n || init) ll_number <= '0;
    else if (ll_take) ll_number <= ll_number + 1'b1;
    if (!rst_n || init) ll_since_init = 1'b1;
  end

  function automatic void check_ll_number(kd_ll_desc_t d, string where);
    kd_ll_num_t want;
    want = ll_num_q.pop_front();
    if (d.number != want) fail($sformatf("%s message number %0d, expected %0d", where, d.number, want));
    if (d.rsvd != '0) fail($sformatf("%s descriptor bits [15:14] set", where));
    if (ll_since_init) begin
      if (want == '0) ll_first_after_init++;
    end else begin
      if (want == '0 && ll_last_sent == '1) ll_number_wraps++;
      if (want != kd_ll_num_t'(ll_last_sent + 1'b1)) ll_numbers_skipped++;
    end
    ll_since_init = 1'b0;
    ll_last_sent = want;
    ll_numbers_checked++;
  endfunction

  always @(posedge clk) if (ll_valid && !tx_en) ll_wait_down <= 1'b1;

  // LL messages taken for flits that an abort cuts before their last beat are lost, except a window
  // message whose beat the abort stopped in the packer: it is sent again after the retrain. The abort
  // is driven in abort_cycle and seen by the unit in the next cycle, and a last beat that leaves in
  // that cycle completes its flit. A last beat leaves 5 cycles after its beat 0 take at x16, 8 at x8,
  // and 4 after a window take.
  function automatic void ll_cut(int abort_cycle, bit x8);
    int i;
    i = ll_take_cycle_q.size() - 1;
    while (i >= 0 && ll_take_cycle_q[i] >= abort_cycle - (x8 ? 7 : 4)) begin
      int last_beat;
      last_beat = ll_take_cycle_q[i] + (ll_win_q[i] ? 4 : (x8 ? 8 : 5));
      if (ll_win_q[i] && ll_take_cycle_q[i] == abort_cycle) begin
        ll_held_kept++;
      end else if (last_beat > abort_cycle + 1) begin
        ll_take_cycle_q.delete(i);
        ll_num_q.delete(i);
        ll_tag_q.delete(i);
        ll_len_q.delete(i);
        ll_data_q.delete(i);
        ll_win_q.delete(i);
      end
      i--;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ll_valid <= 1'b0;
      ll_next_tag <= '0;
      ll_wait_down <= 1'b0;
    end else begin
      if (ll_take) begin
        ll_valid <= 1'b0;
        ll_num_q.push_back(ll_number);
        ll_tag_q.push_back(int'(ll_tag));
        ll_data_q.push_back(ll_data);
        ll_len_q.push_back(int'(ll_len));
        ll_take_cycle_q.push_back(cycle);
        ll_win_q.push_back(tx_mode.width == WIDTH_X8 && cycle == beat0_out_cycle + 2);
        if (!ll_wait_down && cycle - ll_valid_since > ll_wait_max && tx_mode.width == WIDTH_X16)
          ll_wait_max = cycle - ll_valid_since;
        if (!ll_wait_down && cycle - ll_valid_since > ll_wait_max_x8 && tx_mode.width == WIDTH_X8)
          ll_wait_max_x8 = cycle - ll_valid_since;
        ll_wait_down <= 1'b0;
      end
      if ((!ll_valid || ll_take) && !ll_block && tx_en && ($urandom % 100) < ll_pct) begin
        int n;
        n = 1 + ($urandom % 56);
        ll_valid <= 1'b1;
        ll_tag <= ll_next_tag;
        ll_next_tag <= ll_next_tag + 1'b1;
        ll_len <= 6'(n);
        for (int k = 0; k < 56; k++) ll_data[8*k+:8] <= (k < n) ? 8'($urandom) : 8'h00;
        ll_valid_since <= cycle + 1;
      end
    end
  end

  // LOCAL RECEIVE SIDE (not under test here)
  always @(posedge clk) begin
    if (!rst_n) begin
      freed_count <= '0;
      local_ack <= '0;
      local_ack_valid <= 1'b0;
      nak_pending <= 1'b0;
    end else begin
      if (($urandom % 4) == 0) freed_count[$urandom%NC] <= freed_count[$urandom%NC] + 8'd1;
      if (($urandom % 40) == 0) begin
        local_ack <= local_ack + 1'b1;
        local_ack_valid <= 1'b1;
      end
    end
  end

  // FLITS SENT
  typedef logic [63:0][31:0] flit_t;

  typedef struct {
    flit_t words;
    int bulk_end;
    int arrive;
    bit corrupt;
  } sent_t;

  sent_t chan_q[$];
  flit_t orig_flit[1024];
  bit orig_valid[1024];
  int orig_end[1024];
  int orig_bulk_end[1024];
  kd_seq_t newest_sent;  // newest sequence number sent new
  bit any_sent;
  int replays_seen = 0;
  int replay_flits = 0;
  int new_flits = 0;
  int ll_only_flits = 0;
  int pad_replays = 0;
  int dr1_replays = 0;
  int max_outstanding = 0;
  int evt_replay_count = 0;
  int evt_bad_ack_count = 0;
  int retrain_req_count = 0;
  kd_seq_t last_acked_tb;  // what the DUT should hold as last acked
  int corrupt_seq_q[$];  // sequence numbers to corrupt at their next sending
  int corrupt_next_payload;  // corrupt the next payload flit sent
  kd_seq_t prev_payload_seq;
  bit prev_payload_valid;
  int wrap_nak_seen = 0;

  // Last word of the last bulk segment
  function automatic int data_end(flit_t f, int bulk_end);
    kd_hdr_t h;
    int pos;
    int last;
    h = kd_hdr_t'(f[0]);
    pos = h.ll ? 16 : 1;
    last = 0;
    while (pos <= bulk_end) begin
      kd_seg_hdr_t s;
      int words;
      s = kd_seg_hdr_t'(f[pos]);
      // an LL window is skipped like a null segment, and a replay sends it empty
      if (s.kind == SK_NULL || s.kind == SK_LL_WIN) words = int'(s.length);
      else words = (int'(s.length) + 3) / 4;
      if (s.kind != SK_NULL && s.kind != SK_LL_WIN) last = pos + words;
      pos = pos + 1 + words;
    end
    return last;
  endfunction

  // Bulk segments of a flit: kind, flags, length and data, nulls left out
  function automatic void bulk_list(flit_t f, int first, int bulk_end, ref logic [31:0] list[$]);
    int pos;
    list.delete();
    pos = first;
    while (pos <= bulk_end) begin
      kd_seg_hdr_t s;
      int words;
      s = kd_seg_hdr_t'(f[pos]);
      if (s.kind == SK_NULL || s.kind == SK_LL_WIN) words = int'(s.length);
      else words = (int'(s.length) + 3) / 4;
      if (s.kind != SK_NULL && s.kind != SK_LL_WIN) for (int w = 0; w <= words; w++) list.push_back(f[pos+w]);
      pos = pos + 1 + words;
    end
  endfunction

  function automatic void check_structure(flit_t f, int bulk_end, bit replay);
    kd_hdr_t h;
    int pos;
    int hdrs[4];
    int first;
    h = kd_hdr_t'(f[0]);
    first = h.ll ? 16 : 1;
    if (h.ftype == FT_CONTROL) first = 3;
    for (int b = 0; b < 4; b++) hdrs[b] = 0;
    for (int w = bulk_end + 1; w < 64; w++)
    if (f[w] != '0) fail($sformatf("word %0d beyond the bulk end", w));
    pos = first;
    while (pos <= bulk_end) begin
      kd_seg_hdr_t s;
      int words;
      s = kd_seg_hdr_t'(f[pos]);
      if (s.kind == SK_NULL || s.kind == SK_LL_WIN) words = int'(s.length);
      else if (s.kind[3]) words = (int'(s.length) + 3) / 4;
      else begin
        fail($sformatf("segment kind %0d at word %0d", s.kind, pos));
        return;
      end
      hdrs[pos/16]++;
      pos = pos + 1 + words;
    end
    if (pos != bulk_end + 1) fail($sformatf("bulk area not tiled: ends at %0d", pos - 1));
    for (int b = 0; b < 4; b++)
    if (hdrs[b] > 3) fail($sformatf("%0d headers in beat %0d", hdrs[b], b));
  endfunction

  // Replayed flit carries the stored bulk; words 1 to 15 are LL or null only where the original had LL
  function automatic void check_replay(flit_t f, int bulk_end, kd_seq_t seq);
    logic [31:0] a[$];
    logic [31:0] b[$];
    kd_hdr_t ho;
    kd_hdr_t hr;
    int first_o;
    ho = kd_hdr_t'(orig_flit[seq]);
    hr = kd_hdr_t'(f[0]);
    first_o = ho.ll ? 16 : 1;
    if (!ho.ll && hr.ll) fail("LL in words 1 to 15 of a replay whose original carried bulk there");
    if (ho.ll) begin
      kd_seg_hdr_t w1;
      w1 = kd_seg_hdr_t'(f[1]);
      if (!hr.ll && (w1.kind != SK_NULL || w1.length != 8'd14))
        fail("replay of an LL flit without LL has no null in words 1 to 15");
    end else begin
      dr1_replays++;
    end
    if (bulk_end > orig_bulk_end[seq]) pad_replays++;
    if (bulk_end < orig_end[seq]) fail("replay in a mode with less space than the stored flit");
    bulk_list(orig_flit[seq], first_o, orig_bulk_end[seq], a);
    bulk_list(f, hr.ll ? 16 : (ho.ll ? 16 : 1), bulk_end, b);
    if (a.size() != b.size())
      fail($sformatf("replay of %0d: %0d bulk words, original %0d", seq, b.size(), a.size()));
    else
      for (int i = 0; i < a.size(); i++)
      if (a[i] != b[i]) begin
        fail($sformatf("replay of %0d differs at bulk word %0d", seq, i));
        break;
      end
  endfunction

  flit_t cur;
  int beat_cycle[4];
  kd_fec_e cur_fec;
  kd_width_e cur_width;
  kd_flit_kind_e prev_kind;

  // A stored flit follows at most one inserted LL flit
  always @(posedge clk) begin
    if (rst_n && u_dut.u_packer.u_slot.dec) begin
      if (u_dut.u_packer.u_slot.dec_flit.kind == FK_LL_ONLY && prev_kind == FK_LL_ONLY)
        fail("two inserted LL flits in a row");
      prev_kind <= u_dut.u_packer.u_slot.dec_flit.kind;
    end
    if (rst_n && peer_ack_valid && peer_nak && u_dut.u_retry.replaying_r) nak_in_replay++;
    if (rst_n && u_dut.u_retry.ack_good && !u_dut.u_retry.nak_r && u_dut.u_retry.replaying_taken &&
        u_dut.u_retry.ack_offset != '0 && 7'(u_dut.u_retry.ack_offset) >= u_dut.u_retry.ptr_pos)
      ack_passed_pointer++;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && evt_replay) evt_replay_count++;
    if (rst_n && evt_bad_ack) evt_bad_ack_count++;
    if (rst_n && ll_drop) ll_drop_count++;
    if (rst_n && retrain_req) retrain_req_count++;
    if (rst_n && beat_valid) begin
      cur[16*beat_idx+:16] = beat;
      if (beat_idx == 2'd0) begin
        cur_fec   = fec;
        cur_width = width;
      end
      if (beat_idx != 2'd0 && beat_cycle[beat_idx-1] != cycle - (width == WIDTH_X8 ? 2 : 1))
        fail("beat spacing");
      beat_cycle[beat_idx] = cycle;
      if (beat_idx == 2'd0) beat0_out_cycle = cycle;
      if (beat_idx == 2'd3) begin
        kd_hdr_t h;
        sent_t s;
        int bulk_end;
        kd_ll_num_t beat0_number;
        bit window_sent;
        window_sent = 0;
        bulk_end = 62 - int'(fec_t(cur_fec));
        h = kd_hdr_t'(cur[0]);
        check_structure(cur, bulk_end, 1'b1);
        // LL carried once, in order
        if (h.ll) begin
          kd_ll_desc_t d;
          d = kd_ll_desc_t'(cur[1]);
          if (ll_tag_q.size() == 0)
            fail($sformatf("LL with none taken: tag %0d length %0d number %0d (type %0d seq %0d)", d.tag,
                           d.length, d.number, h.ftype, h.seq));
          else begin
            if (int'(d.tag) != ll_tag_q[0] || int'(d.length) != ll_len_q[0])
              fail($sformatf(
                   "LL descriptor tag %0d length %0d, expected %0d %0d (type %0d seq %0d)",
                   d.tag,
                   d.length,
                   ll_tag_q[0],
                   ll_len_q[0],
                   h.ftype,
                   h.seq
                   ));
            for (int j = 2; j < 16; j++) if (cur[j] != ll_data_q[0][32*(j-2)+:32]) fail("LL data");
            check_ll_number(d, "beat 0");
            beat0_number = d.number;
            void'(ll_tag_q.pop_front());
            void'(ll_len_q.pop_front());
            void'(ll_data_q.pop_front());
            void'(ll_take_cycle_q.pop_front());
            void'(ll_win_q.pop_front());
          end
          if (h.ftype == FT_IDLE) ll_only_flits++;
        end
        // a window at word 32 of an x8 flit carries the next one
        if (cur_width == WIDTH_X8 && h.ftype != FT_PAYLOAD && cur[32][3:0] == SK_LL_WIN) begin
          kd_ll_desc_t d;
          d = kd_ll_desc_t'(cur[33]);
          if (ll_tag_q.size() == 0)
            fail($sformatf("LL window with none taken: tag %0d length %0d number %0d", d.tag, d.length,
                           d.number));
          else begin
            if (int'(d.tag) != ll_tag_q[0] || int'(d.length) != ll_len_q[0])
              fail($sformatf("LL window tag %0d length %0d, expected %0d %0d", d.tag, d.length,
                             ll_tag_q[0], ll_len_q[0]));
            for (int j = 2; j < 16; j++)
            if (cur[32+j] != ll_data_q[0][32*(j-2)+:32]) fail("LL window data");
            check_ll_number(d, "window");
            if (h.ll && beat0_number == '1 && d.number == '0) ll_wrap_in_flit++;
            window_sent = 1;
            void'(ll_tag_q.pop_front());
            void'(ll_len_q.pop_front());
            void'(ll_data_q.pop_front());
            void'(ll_take_cycle_q.pop_front());
            void'(ll_win_q.pop_front());
          end
        end
        if (cur_width == WIDTH_X8) ll_odd_pairs = (h.ll && window_sent && beat0_number[0]) ? ll_odd_pairs + 1 : 0;
        s.words = cur;
        s.bulk_end = bulk_end;
        s.arrive = cycle + chan_delay;
        s.corrupt = 0;
        if (h.ftype == FT_PAYLOAD || h.ftype == FT_SPLIT) begin
          if (h.seq == kd_seq_t'(newest_sent + 1'b1)) begin
            new_flits++;
            newest_sent = h.seq;
            any_sent = 1;
            orig_flit[h.seq] = cur;
            orig_valid[h.seq] = 1;
            orig_end[h.seq] = data_end(cur, bulk_end);
            orig_bulk_end[h.seq] = bulk_end;
            if (seq_dist(newest_sent, last_acked_tb) > max_outstanding)
              max_outstanding = seq_dist(newest_sent, last_acked_tb);
            if (seq_dist(newest_sent, last_acked_tb) > 64) fail("more than 64 flits unacked");
          end else begin
            replay_flits++;
            // the DUT chose the flit a few cycles ago, so an ack may have passed it since
            if (!orig_valid[h.seq] || seq_dist(newest_sent, h.seq) >= 64)
              fail($sformatf("replay of %0d outside the unacked range", h.seq));
            else check_replay(cur, bulk_end, h.seq);
          end
          if (corrupt_next_payload > 0) begin
            s.corrupt = 1;
            corrupt_next_payload--;
          end
          foreach (corrupt_seq_q[i]) begin
            if (corrupt_seq_q[i] == int'(h.seq)) begin
              s.corrupt = 1;
              corrupt_seq_q.delete(i);
              break;
            end
          end
        end
        if (h.ftype == FT_CONTROL) begin
          kd_ctrl_word_t cw;
          cw = kd_ctrl_word_t'(cur[2]);
          if (drop_controls) s.corrupt = 1;
          if (cw.index == 2'd0) begin
            // every stored flit packed for more space than the target must be acked by now
            for (int k = 1; k <= seq_dist(newest_sent, last_acked_tb); k++) begin
              kd_seq_t q;
              q = last_acked_tb + kd_seq_t'(k);
              if (orig_end[q] > 62 - int'(fec_t(cw.mode.fec)))
                fail($sformatf(
                     "control flit sent with flit %0d packed for more space still unacked", q));
            end
          end
        end
        if (h.ftype == FT_IDLE && corrupt_idle_next > 0 && !h.ll) begin
          s.corrupt = 1;
          corrupt_idle_next--;
        end
        if (peer_mode_check && (cur_width != peer_mode.width || cur_fec != peer_mode.fec))
          s.corrupt = 1;
        if (($urandom % 1000) < corrupt_permille) s.corrupt = 1;
        chan_q.push_back(s);
      end
    end
  end

  // PEER RECEIVER (go-back-N)
  kd_seq_t peer_expected;
  bit peer_nak_open;
  bit peer_nak_due;
  int rx_msg[NC];
  int rx_off[NC];
  int used_lines[NC];
  int freed_total[NC];
  int free_due[NC][$];
  int delivered_flits = 0;

  function automatic void deliver(flit_t f, int bulk_end);
    kd_hdr_t h;
    int pos;
    h   = kd_hdr_t'(f[0]);
    pos = h.ll ? 16 : 1;
    while (pos <= bulk_end) begin
      kd_seg_hdr_t s;
      int words;
      s = kd_seg_hdr_t'(f[pos]);
      if (s.kind == SK_NULL || s.kind == SK_LL_WIN) begin
        words = int'(s.length);
      end else begin
        int c;
        int bytes;
        c = int'(s.kind[2:0]);
        bytes = int'(s.length);
        words = (bytes + 3) / 4;
        if (s.som != (rx_off[c] == 0)) fail($sformatf("SOM class %0d", c));
        if (exp_len[c].size() == 0) fail($sformatf("class %0d data with nothing queued", c));
        else begin
          for (int k = 0; k < bytes; k++) begin
            if (f[pos+1+k/4][8*(k%4)+:8] != msg_byte(c, rx_msg[c], rx_off[c] + k)) begin
              fail($sformatf("class %0d message %0d byte %0d", c, rx_msg[c], rx_off[c] + k));
              break;
            end
          end
          for (int k = 0; k < words; k++) begin
            if (((rx_off[c] / 4 + k) % 16) == 0) begin
              used_lines[c]++;
              free_due[c].push_back(cycle + free_delay);
              if (used_lines[c] > int'(class_buf_lines(kd_class_e'(c)))) fail("credit overrun");
            end
          end
          rx_off[c] += bytes;
          if (s.eom) begin
            if (rx_off[c] != exp_len[c][0]) fail($sformatf("class %0d message length", c));
            void'(exp_len[c].pop_front());
            rx_msg[c]++;
            rx_off[c] = 0;
          end
        end
      end
      pos = pos + 1 + words;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && !chan_cut) begin
      while (chan_q.size() != 0 && chan_q[0].arrive <= cycle) begin
        sent_t   s;
        kd_hdr_t h;
        s = chan_q.pop_front();
        h = kd_hdr_t'(s.words[0]);
        if (s.corrupt) begin
          if (!peer_nak_open) begin
            peer_nak_open = 1;
            peer_nak_due  = 1;
          end
        end else if (h.ftype == FT_PAYLOAD || h.ftype == FT_SPLIT) begin
          if (h.seq == peer_expected) begin
            deliver(s.words, s.bulk_end);
            delivered_flits++;
            peer_expected = peer_expected + 1'b1;
            peer_nak_open = 0;
          end else if (seq_dist(
                  peer_expected, h.seq
              ) >= 1 && seq_dist(
                  peer_expected, h.seq
              ) <= 64) begin
            // duplicate
          end else if (!peer_nak_open) begin
            fail($sformatf(
                 "flit %0d beyond a gap at %0d without an open error episode", h.seq, peer_expected
                 ));
          end
        end
      end
    end
  end

  // PEER HEADERS BACK TO THE DUT
  typedef struct {
    int arrive;
    logic [ACK_W-1:0] ack;
    logic nak;
    int credit_class;
    int credit_count;
    bit lost;
    bit bad;
  } hdr_t;

  hdr_t hdr_q[$];
  int peer_slot = 0;
  int peer_rr = 0;
  int bad_ack_next = 0;

  always @(posedge clk) begin
    peer_ack_valid <= 1'b0;
    peer_credit_valid <= 1'b0;
    if (rst_n && inject_q != 0) begin
      peer_ack_valid <= 1'b1;
      peer_ack <= inject_ack[inject_q-1];
      peer_nak <= 1'b1;
    end
    if (rst_n && !chan_cut) begin
      for (int c = 0; c < NC; c++) begin
        while (free_due[c].size() != 0 && free_due[c][0] <= cycle) begin
          void'(free_due[c].pop_front());
          used_lines[c]--;
          freed_total[c]++;
        end
      end
      peer_slot++;
      if (peer_slot == 4) begin
        hdr_t hd;
        peer_slot = 0;
        hd.arrive = cycle + chan_delay;
        hd.ack = ACK_W'(peer_expected - 1'b1);
        hd.nak = peer_nak_due;
        peer_nak_due = 0;
        hd.credit_class = peer_rr;
        hd.credit_count = freed_total[peer_rr];
        peer_rr = (peer_rr + 1) % NC;
        hd.lost = headers_off || (($urandom % 1000) < lose_permille);
        if (hd.nak && lose_next_nak) begin
          hd.lost = 1;
          lose_next_nak = 0;
        end
        hd.bad = 0;
        if (bad_ack_next > 0 && !hd.lost && !hd.nak) begin
          hd.bad = 1;
          bad_ack_next--;
        end
        hdr_q.push_back(hd);
      end
      if (hdr_q.size() != 0 && hdr_q[0].arrive <= cycle) begin
        hdr_t hd;
        hd = hdr_q.pop_front();
        if (!hd.lost) begin
          kd_seq_t a;
          peer_ack_valid <= 1'b1;
          peer_ack <= hd.ack;
          peer_nak <= hd.nak;
          peer_credit_valid <= 1'b1;
          peer_credit_class <= 3'(hd.credit_class);
          peer_credit_count <= 8'(hd.credit_count);
          if (hd.bad) begin
            // an ack more than 64 flits beyond the last acked one
            peer_ack <= ACK_W'(last_acked_tb + kd_seq_t'(100));
            peer_nak <= 1'b0;
          end else begin
            a = ack_expand(last_acked_tb, hd.ack);
            if (seq_dist(a, last_acked_tb) <= seq_dist(newest_sent, last_acked_tb)) begin
              if (hd.nak && seq_dist(
                      a, last_acked_tb
                  ) == 0 && seq_dist(
                      newest_sent, last_acked_tb
                  ) == 64)
                wrap_nak_seen++;
              last_acked_tb <= a;
            end
          end
        end
      end
    end
  end

  // PHASES
  // Peer and scoreboard as for a fresh link
  function automatic void peer_restart();
    for (int c = 0; c < NC; c++) begin
      exp_len[c].delete();
      free_due[c].delete();
      used_lines[c] = 0;
      freed_total[c] = 0;
      rx_msg[c] = src_msg[c];
      rx_off[c] = 0;
    end
    ll_tag_q.delete();
    ll_len_q.delete();
    ll_data_q.delete();
    ll_take_cycle_q.delete();
    ll_win_q.delete();
    ll_num_q.delete();
    chan_q.delete();
    hdr_q.delete();
    corrupt_seq_q.delete();
    corrupt_next_payload = 0;
    for (int i = 0; i < 1024; i++) orig_valid[i] = 0;
    any_sent = 0;
    newest_sent = '1;
    last_acked_tb = '1;
    peer_expected = '0;
    peer_nak_open = 0;
    peer_nak_due = 0;
  endfunction

  task automatic do_reset();
    rst_n <= 1'b0;
    tx_en <= 1'b0;
    init <= 1'b0;
    abort <= 1'b0;
    link_down <= 1'b1;
    sw_req <= 1'b0;
    repeat (3) @(posedge clk);
    for (int c = 0; c < NC; c++) begin
      exp_len[c].delete();
      free_due[c].delete();
      used_lines[c] = 0;
      freed_total[c] = 0;
      rx_msg[c] = 0;
      rx_off[c] = 0;
      src_msg[c] = 0;
      src_new_msg(c);
    end
    ll_tag_q.delete();
    ll_len_q.delete();
    ll_data_q.delete();
    ll_take_cycle_q.delete();
    ll_win_q.delete();
    ll_num_q.delete();
    chan_q.delete();
    hdr_q.delete();
    corrupt_seq_q.delete();
    corrupt_next_payload = 0;
    for (int i = 0; i < 1024; i++) orig_valid[i] = 0;
    any_sent = 0;
    newest_sent = '1;
    last_acked_tb = '1;
    peer_expected = '0;
    peer_nak_open = 0;
    peer_nak_due = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    init <= 1'b1;
    @(posedge clk);
    init <= 1'b0;
  endtask

  task automatic link_up(kd_mode_t m);
    mode <= m;
    tx_en <= 1'b1;
    link_down <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_delivered(int limit);
    int n;
    n = 0;
    while (n < limit) begin
      bit done;
      @(posedge clk);
      done = 1;
      for (int c = 0; c < NC; c++) if (exp_len[c].size() != 0 || src_off[c] != 0) done = 0;
      if (any_sent && last_acked_tb != newest_sent) done = 0;
      if (done) break;
      n++;
    end
    if (n == limit) fail("traffic did not drain");
  endtask

  task automatic drain();
    quiet = 1;
    wait_delivered(200000);
    repeat (50) @(posedge clk);
    quiet = 0;
  endtask

  function automatic void traffic(logic [NC-1:0] on, int min_b, int max_b);
    cls_on = on;
    for (int c = 0; c < NC; c++) begin
      msg_min[c] = min_b;
      msg_max[c] = max_b;
    end
  endfunction

  task automatic wait_seq(int target);
    while (!(any_sent && newest_sent == kd_seq_t'(target))) @(posedge clk);
  endtask

  kd_mode_t m;
  int replays_before;
  string test_name;

  // ACKS, REPLAYS AND RETRAINS
  task automatic retry_case();
    // 1. NAK in the middle of the window
    do_reset();
    m = '{WIDTH_X16, FEC_OFF};
    link_up(m);
    wait_seq(20);
    corrupt_seq_q.push_back(30);
    wait_seq(60);
    drain();
    if (replay_flits == 0) fail("no replay after a NAK in the middle of the window");
    $display("phase 1 done: new %0d replayed %0d", new_flits, replay_flits);

    // 2. NAK of the oldest flit at the wrap with 64 flits unacked: a pause so that every earlier flit
    // is acked, then the first new flit is lost and the window fills before its NAK returns
    wait_seq(990);
    chan_delay = 400;
    replay_timeout = 16'd4000;
    drain();
    corrupt_next_payload = 1;
    repeat (3000) @(posedge clk);
    chan_delay = 32;
    drain();
    replay_timeout = 16'd600;
    $display("phase 2 done: most unacked %0d, NAKs of the oldest with 64 unacked %0d",
             max_outstanding, wrap_nak_seen);
    if (max_outstanding != 64) fail("the window never filled");
    if (wrap_nak_seen == 0) fail("no NAK of the oldest flit with a full window at the wrap");

    // 3. NAK during a replay: a lost flit whose NAK is lost too starts a long timeout replay, and
    // a replayed flit is lost as well
    wait_seq(100);
    lose_next_nak = 1;
    corrupt_seq_q.push_back(110);
    while (!u_dut.u_retry.replaying_r) @(posedge clk);
    begin
      int seen;
      seen = replay_flits;
      while (replay_flits == seen) @(posedge clk);
    end
    corrupt_next_payload = 1;
    drain();
    lose_next_nak = 0;

    // 4. lost NAK and acks: timeout replay
    replays_before = evt_replay_count;
    headers_off = 1;
    repeat (replay_timeout + 200) @(posedge clk);
    headers_off = 0;
    drain();
    if (evt_replay_count == replays_before) fail("no timeout replay");

    // 5. bulk in words 1 to 15 replayed under continuous LL
    ll_pct = 100;
    traffic('1, 200, 600);
    repeat (500) @(posedge clk);
    corrupt_next_payload = 3;
    repeat (2000) @(posedge clk);
    drain();
    ll_pct = 20;
    if (dr1_replays == 0) fail("no replay of a flit with bulk in words 1 to 15");

    // 6. switch to more slot space with flits unacked, then replay: pad to the new bulk end
    chan_delay = 150;
    sw_mode <= '{WIDTH_X16, FEC_OFF};
    repeat (300) @(posedge clk);
    // first move to 16 parity so the next switch raises the slot space
    sw_mode <= '{WIDTH_X16, FEC_P16};
    sw_req  <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    wait (sw_done);
    // the first payload flit after the switch is lost: the replay sends only flits that fit
    corrupt_next_payload = 1;
    drain();
    sw_mode <= '{WIDTH_X16, FEC_P8};
    repeat (200) @(posedge clk);
    corrupt_next_payload = 1;
    sw_req <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    wait (sw_done);
    drain();
    chan_delay = 32;
    if (pad_replays == 0) fail("no replay padded to a larger bulk area");

    // 7. retrain keeps the state and replays from the oldest unacked flit
    chan_delay = 100;
    repeat (500) @(posedge clk);
    abort <= 1'b1;
    tx_en <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    ll_cut(cycle - 1, tx_mode.width == WIDTH_X8);
    repeat (100) @(posedge clk);
    // flits cut on the way count as lost
    for (int i = 0; i < chan_q.size(); i++) if (chan_q[i].arrive > cycle) chan_q[i].corrupt = 1;
    mode  <= tx_mode;
    tx_en <= 1'b1;
    chan_delay = 32;
    drain();

    // 8. an ack outside the valid range is discarded and counted
    bad_ack_next = 3;
    repeat (400) @(posedge clk);
    drain();
    if (evt_bad_ack_count != 3)
      fail($sformatf("%0d bad acks counted, expected 3", evt_bad_ack_count));

    // 9. the replay timer expires while acks are still on the way: acks pass the replay pointer
    chan_delay = 120;
    replay_timeout = 16'd150;
    repeat (6000) @(posedge clk);
    replay_timeout = 16'd600;
    chan_delay = 32;
    drain();
    $display("phase 9 done: replays %0d", evt_replay_count);

    // 10. a corrupted idle flit with nothing unacked: a NAK naming the newest flit, no replay
    drain();
    replays_before = evt_replay_count;
    quiet = 1;
    repeat (200) @(posedge clk);
    corrupt_idle_next = 1;
    repeat (400) @(posedge clk);
    if (evt_replay_count != replays_before)
      fail("a replay after a corrupted idle flit with nothing unacked");
    quiet = 0;

    // 11. a lost NAK: only the timer recovers
    replays_before = evt_replay_count;
    lose_next_nak = 1;
    repeat (200) @(posedge clk);
    corrupt_next_payload = 1;
    repeat (replay_timeout + 600) @(posedge clk);
    drain();
    if (evt_replay_count == replays_before) fail("no timeout replay after a lost NAK");
    lose_next_nak = 0;

    // 12. retrain while a switch to less slot space waits for large flits: up again in the larger
    // mode, the switch runs again and no large flit is sent in the smaller mode
    sw_mode <= '{WIDTH_X16, FEC_OFF};
    sw_req  <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    wait (sw_done);
    repeat (400) @(posedge clk);
    headers_off = 1;
    repeat (100) @(posedge clk);
    sw_mode <= '{WIDTH_X16, FEC_P16};
    sw_req  <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    repeat (100) @(posedge clk);
    if (u_dut.u_packer.u_slot.sw_state_r != 2'd1) fail("switch did not wait for the large flits");
    abort <= 1'b1;
    tx_en <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    ll_cut(cycle - 1, tx_mode.width == WIDTH_X8);
    repeat (60) @(posedge clk);
    for (int i = 0; i < chan_q.size(); i++) if (chan_q[i].arrive > cycle) chan_q[i].corrupt = 1;
    mode  <= '{WIDTH_X16, FEC_OFF};
    tx_en <= 1'b1;
    headers_off = 0;
    repeat (20) @(posedge clk);
    sw_req <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    wait (sw_done);
    drain();
    if (tx_mode != sw_mode) fail("switch after the retrain did not finish");

    // 13. all four control flits lost: the peer stays in the old mode, replays make no progress,
    // the replay limit asks for a retrain, and the link comes up in the new mode
    replay_timeout = 16'd300;
    replay_limit = 8'd4;
    peer_mode = tx_mode;
    peer_mode_check = 1;
    drop_controls = 1;
    sw_mode <= '{WIDTH_X8, FEC_P8};
    sw_req  <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    wait (sw_done);
    drop_controls = 0;
    begin
      int count_before;
      int n;
      count_before = retrain_req_count;
      n = 0;
      while (retrain_req_count == count_before && n < 100000) begin
        @(posedge clk);
        n++;
      end
      if (retrain_req_count == count_before)
        fail("no retrain request with the peer in the old mode");
    end
    abort <= 1'b1;
    tx_en <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    ll_cut(cycle - 1, tx_mode.width == WIDTH_X8);
    repeat (60) @(posedge clk);
    for (int i = 0; i < chan_q.size(); i++) if (chan_q[i].arrive > cycle) chan_q[i].corrupt = 1;
    peer_mode = sw_mode;
    mode  <= sw_mode;
    tx_en <= 1'b1;
    drain();
    peer_mode_check = 0;
    replay_timeout = 16'd600;
    replay_limit = 8'd8;

    // 14. random flit and header loss at x8
    corrupt_permille = 20;
    lose_permille = 30;
    repeat (20000) @(posedge clk);
    corrupt_permille = 0;
    lose_permille = 0;
    drain();

    // 14a. aborts in the cycle after an LL window decision at x8: the message has not left the packer,
    // so it is sent first after the retrain, with its own number
    begin
      int held_before;
      int drops_before;
      held_before = ll_held_kept;
      drops_before = ll_drop_count;
      if (tx_mode.width != WIDTH_X8) fail("phase 14a does not run at x8");
      ll_pct = 100;
      for (int k = 0; k < 6; k++) begin
        int n;
        int cut_at;
        n = 0;
        repeat ($urandom_range(40, 400)) @(posedge clk);
        @(posedge clk);
        while (!(ll_take && cycle == beat0_out_cycle + 2) && n < 4000) begin
          @(posedge clk);
          n++;
        end
        abort <= 1'b1;
        tx_en <= 1'b0;
        @(posedge clk);
        abort <= 1'b0;
        cut_at = cycle - 1;
        ll_cut(cut_at, 1'b1);
        repeat (100) @(posedge clk);
        for (int i = 0; i < chan_q.size(); i++) if (chan_q[i].arrive > cycle) chan_q[i].corrupt = 1;
        mode  <= tx_mode;
        tx_en <= 1'b1;
        drain();
        if (ll_take_cycle_q.size() != 0 && ll_take_cycle_q[0] <= cut_at)
          fail("a window message held across an abort was not sent after it");
      end
      ll_pct = 20;
      if (ll_held_kept - held_before < 6)
        fail($sformatf("only %0d of 6 aborts stopped a window message in the packer",
                       ll_held_kept - held_before));
      if (ll_drop_count != drops_before) fail("a held window message dropped without a link-down");
      $display("phase 14a done: %0d window messages held across an abort and sent again",
               ll_held_kept - held_before);
    end

    // 15. no progress at all: replay limit asks for a retrain
    begin
      int count_before;
      count_before = retrain_req_count;
      headers_off  = 1;
      repeat ((replay_limit + 2) * replay_timeout) @(posedge clk);
      if (retrain_req_count == count_before) fail("no retrain request after the replay limit");
      headers_off = 0;
      drain();
    end

    // 16. reset in the middle of traffic, with flits unacked, then a fresh link
    corrupt_permille = 20;
    repeat (3000) @(posedge clk);
    corrupt_permille = 0;
    do_reset();
    m = '{WIDTH_X16, FEC_P8};
    link_up(m);
    repeat (3000) @(posedge clk);
    drain();

    // 17. link-down with messages partly sent: the queues drop them, headers of the old link that
    // meet the init are dropped with their events, and every class starts on a message after link-up
    traffic('1, 200, 600);
    begin
      int cut;
      int unacked;
      int replays_at_init;
      int bad_acks_at_init;
      int msgs_before[NC];
      cut = 0;
      while (cut == 0) begin
        @(posedge clk);
        for (int c = 0; c < NC; c++) if (rx_off[c] != 0) cut++;
      end
      unacked  = seq_dist(newest_sent, last_acked_tb);
      chan_cut = 1;
      link_down <= 1'b1;
      abort <= 1'b1;
      tx_en <= 1'b0;
      @(posedge clk);
      abort <= 1'b0;
      repeat (40) @(posedge clk);
      if (unacked == 0) fail("no flit unacked at the link-down");
      for (int c = 0; c < NC; c++) begin
        if (u_dut.o_cls_ready[c]) fail($sformatf("class %0d ready while the link is down", c));
        if (!queue_empty[c])
          fail($sformatf("class %0d queue holds lines while the link is down", c));
      end
      // a NAK inside the old window, then an ack outside the new one in the init cycle
      inject_ack[0] = ACK_W'(last_acked_tb);
      inject_ack[1] = ACK_W'(5);
      inject_q <= 1;
      @(posedge clk);
      inject_q <= 2;
      replays_at_init  = evt_replay_count;
      bad_acks_at_init = evt_bad_ack_count;
      @(posedge clk);
      inject_q <= 0;
      init <= 1'b1;
      @(posedge clk);
      init <= 1'b0;
      repeat (10) @(posedge clk);
      if (evt_replay_count != replays_at_init) fail("replay event after init");
      if (evt_bad_ack_count != bad_acks_at_init) fail("bad ack event after init");
      if (u_dut.u_retry.replaying_r || u_dut.u_retry.ack_valid_r)
        fail("old header acted on after init");
      peer_restart();
      for (int c = 0; c < NC; c++) msgs_before[c] = rx_msg[c];
      chan_cut = 0;
      link_up('{WIDTH_X16, FEC_P16});
      repeat (3000) @(posedge clk);
      drain();
      for (int c = 0; c < NC; c++)
      if (rx_msg[c] == msgs_before[c])
        fail($sformatf("class %0d delivered nothing after link-up", c));
      $display("phase 17 done: %0d classes cut mid-message, %0d flits unacked at the link-down",
               cut, unacked);
    end

    if (nak_in_replay == 0) fail("no NAK arrived during a replay");
    if (ack_passed_pointer == 0) fail("no ack passed the replay pointer");
    $display(
        "RESULT retry: new %0d replayed %0d LL-only %0d DR1 %0d padded %0d replays %0d bad acks %0d retrain requests %0d",
        new_flits, replay_flits, ll_only_flits, dr1_replays, pad_replays, evt_replay_count,
        evt_bad_ack_count, retrain_req_count);
    $display(
        "longest LL wait for a take: %0d cycles at x16, %0d at x8; NAKs during a replay %0d; acks past the replay pointer %0d",
        ll_wait_max, ll_wait_max_x8, nak_in_replay, ack_passed_pointer);
    if (ll_wait_max > 4 || ll_wait_max_x8 > 4) fail("an LL message waited more than 4 cycles");
  endtask

  // RETRAINS
  task automatic abort_now();
    abort <= 1'b1;
    tx_en <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    ll_cut(cycle - 1, tx_mode.width == WIDTH_X8);
  endtask

  // Abort in the cycle after an LL window decision, so that the window message is held
  task automatic abort_after_window();
    int n;
    if (tx_mode.width != WIDTH_X8) fail("window abort at x16");
    n = 0;
    @(posedge clk);
    while (!(ll_take && cycle == beat0_out_cycle + 2) && n < 4000) begin
      @(posedge clk);
      n++;
    end
    if (n == 4000) fail("no LL window decision to abort after");
    abort_now();
  endtask

  task automatic retrain_done();
    repeat (100) @(posedge clk);
    for (int i = 0; i < chan_q.size(); i++) if (chan_q[i].arrive > cycle) chan_q[i].corrupt = 1;
    mode  <= tx_mode;
    tx_en <= 1'b1;
  endtask

  task automatic switch_to(kd_mode_t target);
    sw_mode <= target;
    sw_req  <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    wait (sw_done);
    @(posedge clk);
    if (tx_mode != target) fail("mode after switch");
  endtask

  // MESSAGE NUMBER CASES
  // Replays, cut and held messages, a mode switch, the wrap inside one x8 flit, a link-down with a
  // held message, and a reset, with a message offered in every cycle the packer allows
  task automatic ll_number_case();
    int held_before;
    int drops_before;
    int tries;
    int n;

    do_reset();
    ll_pct = 100;
    gap_pct = 50;
    traffic('1, 1, 300);
    link_up('{WIDTH_X8, FEC_P8});

    // replayed flits with fresh messages, and retrains that cut or hold messages
    corrupt_permille = 10;
    held_before = ll_held_kept;
    drops_before = ll_drop_count;
    for (int k = 0; k < 8; k++) begin
      repeat ($urandom_range(2000, 6000)) @(posedge clk);
      if (k % 2 == 0) abort_after_window();
      else abort_now();
      retrain_done();
    end
    repeat (2000) @(posedge clk);
    corrupt_permille = 0;
    drain();
    if (ll_held_kept - held_before < 4)
      fail($sformatf("only %0d of 4 window aborts held a message", ll_held_kept - held_before));

    // inserted LL flits ahead of control flits, and a retrain at x16
    switch_to('{WIDTH_X16, FEC_P16});
    corrupt_permille = 10;
    repeat (3000) @(posedge clk);
    abort_now();
    retrain_done();
    repeat (3000) @(posedge clk);
    corrupt_permille = 0;
    drain();
    switch_to('{WIDTH_X8, FEC_P8});
    if (ll_drop_count != drops_before) fail("a held window message dropped without a link-down");

    // the wrap: LL input is paused and resumed until the flits carry pairs with an odd number in
    // beat 0, so that 65535 and 0 share a flit
    n = 0;
    while (ll_number < 16'hF800 && n < 400000) begin
      @(posedge clk);
      n++;
    end
    tries = 0;
    while (ll_odd_pairs < 20 && tries < 40) begin
      ll_pct = 0;
      repeat (40 + $urandom_range(0, 7)) @(posedge clk);
      ll_pct = 100;
      repeat (200) @(posedge clk);
      tries++;
    end
    if (ll_odd_pairs < 20) fail("no run of message pairs with an odd number in beat 0");
    n = 0;
    while (ll_number_wraps == 0 && n < 40000) begin
      @(posedge clk);
      n++;
    end
    if (ll_number_wraps == 0) fail("the message numbers did not wrap");

    // replays and a held message after the wrap
    $display("cycle %0d: wrapped", cycle);
    corrupt_permille = 10;
    repeat (4000) @(posedge clk);
    abort_after_window();
    retrain_done();
    repeat (2000) @(posedge clk);
    corrupt_permille = 0;
    drain();

    // link-down with a held window message: it is dropped, and the next link numbers from 0
    $display("cycle %0d: link-down with a held window message", cycle);
    drops_before = ll_drop_count;
    held_before = ll_held_kept;
    n = 0;
    @(posedge clk);
    while (!(ll_take && cycle == beat0_out_cycle + 2) && n < 4000) begin
      @(posedge clk);
      n++;
    end
    chan_cut = 1;
    link_down <= 1'b1;
    abort_now();
    repeat (40) @(posedge clk);
    if (ll_held_kept - held_before != 1) fail("the link-down held no window message");
    if (ll_drop_count - drops_before != 1)
      fail($sformatf("%0d held messages dropped at the link-down, expected 1", ll_drop_count - drops_before));
    init <= 1'b1;
    @(posedge clk);
    init <= 1'b0;
    @(posedge clk);
    peer_restart();
    chan_cut = 0;
    link_up('{WIDTH_X16, FEC_P16});
    corrupt_permille = 10;
    repeat (3000) @(posedge clk);
    abort_now();
    retrain_done();
    repeat (2000) @(posedge clk);
    corrupt_permille = 0;
    drain();

    // reset in the middle of traffic
    $display("cycle %0d: reset", cycle);
    repeat (500) @(posedge clk);
    do_reset();
    link_up('{WIDTH_X8, FEC_OFF});
    repeat (2000) @(posedge clk);
    drain();
    ll_pct = 20;

    $display("RESULT LL numbers: %0d checked, %0d after a gap, %0d wraps, %0d with 65535 and 0 in one flit, %0d held",
             ll_numbers_checked, ll_numbers_skipped, ll_number_wraps, ll_wrap_in_flit, ll_held_kept);
    if (ll_wrap_in_flit == 0) fail("65535 and 0 never shared a flit");
    if (ll_numbers_skipped == 0) fail("no message number was skipped by a cut flit");
    if (ll_first_after_init != 3) fail($sformatf("%0d links started from number 0, expected 3", ll_first_after_init));
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "link_tx_retry";
    void'($urandom(seed));
    wrr_weights = 32'h1111_1111;
    replay_timeout = 16'd600;
    replay_limit = 8'd8;
    gap_pct = 10;
    ll_pct = 20;
    corrupt_permille = 0;
    lose_permille = 0;
    chan_delay = 32;
    headers_off = 0;
    lose_next_nak = 0;
    drop_controls = 0;
    peer_mode_check = 0;
    corrupt_idle_next = 0;
    quiet = 0;
    free_delay = 30;
    chan_cut = 0;
    inject_q = 0;
    link_down = 1'b1;
    traffic('1, 1, 600);
    tx_en = 1'b0;
    init = 1'b0;
    abort = 1'b0;
    sw_req = 1'b0;
    mode = '0;
    sw_mode = '0;

    if (test_name == "link_tx_ll_number") ll_number_case();
    else retry_case();
    $display("LL message numbers: %0d checked, %0d after a gap, %0d wraps, %0d first after an init",
             ll_numbers_checked, ll_numbers_skipped, ll_number_wraps, ll_first_after_init);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED watchdog");
  end

endmodule
