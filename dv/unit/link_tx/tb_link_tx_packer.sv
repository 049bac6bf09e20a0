// Unit testbench of the transmit class queues and the flit packer.
module tb_link_tx_packer;
  import kd_pkg::*;
  import kd_ltx_pkg::*;

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT SIGNALS
  logic tx_en;
  logic init;
  logic abort;
  kd_mode_t mode;
  logic sw_req;
  kd_mode_t sw_mode;
  logic sw_done;
  kd_mode_t tx_mode;
  logic [31:0] wrr_weights;

  logic [NC-1:0] cls_valid;
  logic [NC-1:0] cls_ready;
  kd_line_t [NC-1:0] cls_line;
  kd_txq_t [NC-1:0] win;
  logic [NC-1:0][4:0] take;
  logic take_en;
  logic [NC-1:0][MSG_PTR_W-1:0] plan_msg;
  kd_msg_desc_t [NC-1:0] desc0;
  kd_msg_desc_t [NC-1:0] desc1;

  logic ll_valid;
  logic [LL_W-1:0] ll_data;
  logic [LL_TAG_W-1:0] ll_tag;
  logic [LL_LEN_W-1:0] ll_len;
  logic ll_take;
  logic ll_block;

  logic peer_credit_valid;
  logic [2:0] peer_credit_class;
  logic [CREDIT_W-1:0] peer_credit_count;
  kd_seq_t local_ack;
  logic local_ack_valid;
  logic nak_pending;
  logic nak_sent;
  logic [NC-1:0][CREDIT_W-1:0] freed_count;

  kd_seq_t next_seq;
  kd_seq_t last_acked;
  logic hold_new;
  logic rp_take;
  logic rp_rd_en;
  kd_seq_t rp_rd_seq;
  logic [1:0] rp_rd_beat;
  logic new_valid;
  logic [5:0] new_end;
  logic new_ll;
  logic st_valid;
  kd_seq_t st_seq;
  logic [1:0] st_idx;
  kd_beat_t st_data;

  logic beat_valid;
  kd_beat_t beat;
  logic [1:0] beat_idx;
  kd_fec_e fec;
  kd_width_e width;

  // DUT
  for (genvar c = 0; c < NC; c++) begin : g_q
    logic [1:0] exists;
    logic [1:0] done;
    logic [1:0][MSG_WORDS_W-1:0] words;
    logic [1:0][1:0] bytes;
    logic [MSG_PTR_W-1:0] head;
    kd_tx_msgq #(
        .DEPTH(MSGQ_DEPTH)
    ) u_msgq (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_link_down (1'b0),  // the link is never taken down here
        .i_valid     (cls_valid[c]),
        .o_ready     (cls_ready[c]),
        .i_line      (cls_line[c]),
        .o_win       (win[c]),
        .i_take      (take[c]),
        .i_take_en   (take_en),
        .i_plan_msg  (plan_msg[c]),
        .o_msg_exists(exists),
        .o_msg_done  (done),
        .o_msg_words (words),
        .o_msg_bytes (bytes),
        .o_msg_head  (head)
    );
    assign desc0[c] = '{exists[0], done[0], words[0], bytes[0]};
    assign desc1[c] = '{exists[1], done[1], words[1], bytes[1]};
  end

  kd_flit_packer u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_tx_en            (tx_en),
      .i_init             (init),
      .i_abort            (abort),
      .i_mode             (mode),
      .i_sw_req           (sw_req),
      .i_sw_mode          (sw_mode),
      .o_sw_done          (sw_done),
      .o_tx_mode          (tx_mode),
      .i_wrr_weights      (wrr_weights),
      .i_win              (win),
      .o_take             (take),
      .o_take_en          (take_en),
      .o_plan_msg         (plan_msg),
      .o_sent_msg         (),
      .i_desc0            (desc0),
      .i_desc1            (desc1),
      .i_link_down        (1'b0),
      .i_ll_valid         (ll_valid),
      .i_ll_data          (ll_data),
      .i_ll_tag           (ll_tag),
      .i_ll_len           (ll_len),
      .o_ll_take          (ll_take),
      .o_ll_block         (ll_block),
      .o_ll_drop          (),
      .i_peer_credit_valid(peer_credit_valid),
      .i_peer_credit_class(peer_credit_class),
      .i_peer_credit_count(peer_credit_count),
      .i_local_ack        (local_ack),
      .i_local_ack_valid  (local_ack_valid),
      .i_nak_pending      (nak_pending),
      .o_nak_sent         (nak_sent),
      .i_freed_count      (freed_count),
      .i_next_seq         (next_seq),
      .i_last_acked       (last_acked),
      .i_hold_new         (hold_new),
      .i_rp_valid         (1'b0),
      .i_rp_seq           ('0),
      .i_rp_ll            (1'b0),
      .i_rp_end           ('0),
      .o_rp_take          (rp_take),
      .o_rp_rd_en         (rp_rd_en),
      .o_rp_rd_seq        (rp_rd_seq),
      .o_rp_rd_beat       (rp_rd_beat),
      .i_rp_data          ('0),
      .o_new_valid        (new_valid),
      .o_new_end          (new_end),
      .o_new_ll           (new_ll),
      .o_st_valid         (st_valid),
      .o_st_seq           (st_seq),
      .o_st_idx           (st_idx),
      .o_st_data          (st_data),
      .o_beat_valid       (beat_valid),
      .o_beat             (beat),
      .o_beat_idx         (beat_idx),
      .o_fec              (fec),
      .o_width            (width)
  );

  // TEST CONFIGURATION
  int seed;
  int errors = 0;
  int cycle = 0;
  logic [NC-1:0] cls_on;  // class generates traffic
  int msg_min[NC];
  int msg_max[NC];
  int gap_pct;  // chance of an idle cycle at a class source
  int ll_pct;  // chance per cycle of a new LL message
  int credit_delay;  // cycles before a started line is freed at the peer
  int hold_pct;
  logic quiet;  // sources stop starting messages

  function automatic void fail(string msg);
    $display("TEST FAILED cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // Data byte k of message m of class c
  function automatic logic [7:0] msg_byte(int c, int m, int k);
    logic [31:0] x;
    x = 32'(c) * 32'h9E37_79B9 ^ 32'(m) * 32'h85EB_CA6B ^ 32'(k) * 32'hC2B2_AE35;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    return x[23:16];
  endfunction

  // SOURCES
  int src_msg[NC];  // message being sent
  int src_len[NC];  // its bytes
  int src_off[NC];  // bytes already sent
  int src_msgs_sent[NC];
  int exp_len[NC][$];  // lengths of messages accepted, per class

  task automatic src_new_msg(int c);
    src_len[c] = msg_min[c] + ($urandom % (msg_max[c] - msg_min[c] + 1));
    src_off[c] = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cls_valid <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (cls_valid[c] && cls_ready[c]) begin
          if (src_off[c] == 0) exp_len[c].push_back(src_len[c]);
          src_off[c] = src_off[c] + 64;
          if (src_off[c] >= src_len[c]) begin
            src_msg[c]++;
            src_msgs_sent[c]++;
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
            for (int k = 0; k < 64; k++) begin
              l.data[8*k+:8] = (k < n) ? msg_byte(c, src_msg[c], src_off[c] + k) : 8'h00;
            end
            cls_line[c]  <= l;
            cls_valid[c] <= 1'b1;
          end
        end
      end
    end
  end

  // PEER CREDIT
  logic [NC-1:0] credit_stop;  // the peer frees no line of these classes
  int used_lines[NC];  // lines started and not yet freed
  int started_lines[NC];
  int freed_total[NC];
  int free_due[NC][$];  // cycle at which each started line is freed
  int free_rate[NC];  // most lines freed per 1,000 cycles, 0 for no limit
  int free_budget[NC];  // thousandths of a line the limit still allows

  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (free_rate[c] == 0) free_budget[c] = 0;
      else if (free_budget[c] < 64000) free_budget[c] += free_rate[c];
    end
    peer_credit_valid <= 1'b0;
    if (rst_n) begin
      int c;
      c = $urandom % NC;
      while (!credit_stop[c] && free_due[c].size() != 0 && free_due[c][0] <= cycle &&
             (free_rate[c] == 0 || free_budget[c] >= 1000)) begin
        if (free_rate[c] != 0) free_budget[c] -= 1000;
        void'(free_due[c].pop_front());
        used_lines[c]--;
        freed_total[c]++;
      end
      if (($urandom % 4) != 0) begin
        peer_credit_valid <= 1'b1;
        peer_credit_class <= 3'(c);
        peer_credit_count <= 8'(freed_total[c]);
      end
    end
  end

  // CREDIT REPORT TIES
  // Two classes get the same number of freed lines right after a flit's last beat; the next report
  // of either must name the lower class.
  logic credit_manual;
  logic tie_armed;
  logic tie_bump;
  int tie_class;
  int tie_first;
  logic [NC-1:0][CREDIT_W-1:0] reported;

  always @(posedge clk) begin
    tie_bump <= 1'b0;
    if (rst_n && tie_armed && beat_valid && beat_idx == 2'd3) begin
      tie_bump  <= 1'b1;
      tie_armed <= 1'b0;
    end
  end

  // LOCAL RECEIVE STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      freed_count <= '0;
      local_ack <= '0;
      local_ack_valid <= 1'b0;
      nak_pending <= 1'b0;
    end else begin
      if (tie_bump) begin
        freed_count[tie_class] <= freed_count[tie_class] + 8'd2;
        freed_count[tie_class+1] <= freed_count[tie_class+1] + 8'd2;
      end else if (!credit_manual && ($urandom % 3) == 0) begin
        int c;
        c = $urandom % NC;
        freed_count[c] <= freed_count[c] + 8'($urandom % 3);
      end
      if (($urandom % 50) == 0) begin
        local_ack <= local_ack + kd_seq_t'($urandom % 5);
        local_ack_valid <= 1'b1;
      end
      if (nak_sent) nak_pending <= 1'b0;
      else if (($urandom % 200) == 0) nak_pending <= 1'b1;
    end
  end

  // SEQUENCE AND ACKS
  int ack_pct;
  kd_seq_t acked_q[$];

  always @(posedge clk) begin
    if (!rst_n || init) begin
      next_seq   <= '0;
      last_acked <= '1;
      acked_q.delete();
    end else begin
      if (new_valid) begin
        next_seq <= next_seq + 1'b1;
        acked_q.push_back(next_seq);
      end
      if (acked_q.size() != 0 && ($urandom % 100) < ack_pct) last_acked <= acked_q.pop_front();
    end
  end

  always @(posedge clk) begin
    if (!rst_n) hold_new <= 1'b0;
    else if (($urandom % 16) == 0) hold_new <= (($urandom % 100) < hold_pct);
  end

  // LL SOURCE
  int ll_sent = 0;
  int ll_seen = 0;
  logic [LL_TAG_W-1:0] ll_next_tag = '0;
  int ll_valid_since;
  int ll_wait_max = 0;
  int ll_tag_q[$];
  int ll_take_cycle_q[$];
  logic [LL_W-1:0] ll_data_q[$];
  int ll_len_q[$];

  // Message numbers as the transmitter must give them: one per placed message, from 0 at link-up
  kd_ll_num_t ll_number;
  kd_ll_num_t ll_num_q[$];
  int ll_numbers_checked = 0;

  always @(posedge clk) begin
    if (!rst_n || init) ll_number <= '0;
    else if (ll_take) ll_number <= ll_number + 1'b1;
  end

  function automatic void check_ll_number(kd_ll_desc_t d, kd_ll_num_t want, string where);
    if (d.number != want) fail($sformatf("%s message number %0d, expected %0d", where, d.number, want));
    if (d.rsvd != '0) fail($sformatf("%s descriptor bits [15:14] set", where));
    ll_numbers_checked++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ll_valid <= 1'b0;
    end else begin
      if (ll_take) begin
        ll_valid <= 1'b0;
        ll_num_q.push_back(ll_number);
        ll_tag_q.push_back(int'(ll_tag));
        ll_data_q.push_back(ll_data);
        ll_len_q.push_back(int'(ll_len));
        ll_take_cycle_q.push_back(cycle);
        if (cycle - ll_valid_since > ll_wait_max) ll_wait_max = cycle - ll_valid_since;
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
        ll_sent++;
      end
    end
  end

  // FLIT PARSER AND RULE CHECKS
  logic [63:0][31:0] flit;
  int beat_cycle[4];
  kd_fec_e flit_fec;
  kd_width_e flit_width;
  int flits = 0;
  int payload_flits = 0;
  int idle_flits = 0;
  int control_flits = 0;
  int ll_flits = 0;
  kd_seq_t exp_seq;
  int rx_msg[NC];
  int rx_off[NC];  // bytes of the current message checked
  int rx_words[NC];  // data words seen in this measurement
  longint data_bytes = 0;
  longint slot_bytes = 0;
  int pad_nulls = 0;
  int cont_pair_beats = 0;  // beats where a continued segment and one more fragment of its class meet
  int expect_switch_at = -1;
  kd_mode_t expect_mode;
  kd_mode_t tx_mode_at_ctrl;
  int credit_hdr_count[NC];
  int hdrs_since_class[NC];
  int max_hdr_gap = 0;

  bit trace;  // print every segment (+TRACE)
  bit trace_wrr;  // print the planner's view of every class at each slot (+TRACE_WRR)

  function automatic void check_flit();
    kd_hdr_t h;
    int bulk_end;
    int first;
    int pos;
    int hdrs_in_beat[4];
    int frags_in_beat[4][NC];  // data fragments of a class, a continued segment included
    bit cont_in_beat[4][NC];  // one of them continues a segment from an earlier beat
    int lines_in_flit[NC];
    int nsegs;
    bit pad_seen;
    bit payload;
    bit split_format;
    bit hdr_at_split;
    h = kd_hdr_t'(flit[0]);
    payload = (h.ftype == FT_PAYLOAD) || (h.ftype == FT_SPLIT);
    // split payload flits, and idle and control flits sent at x8, have a segment header at word 32
    split_format = (h.ftype == FT_SPLIT) || (flit_width == WIDTH_X8 && (h.ftype == FT_IDLE || h.ftype == FT_CONTROL));
    hdr_at_split = 0;
    bulk_end = 62 - int'(fec_t(flit_fec));
    flits++;
    slot_bytes += 4 * bulk_end;

    // ack, nak, credit
    for (int c = 0; c < NC; c++) hdrs_since_class[c]++;
    hdrs_since_class[h.credit_class] = 0;
    reported[h.credit_class] = h.credit_count;
    if (tie_first < 0 && !tie_armed && !tie_bump && (int'(h.credit_class) == tie_class ||
        int'(h.credit_class) == tie_class + 1) && h.credit_count == freed_count[h.credit_class])
      tie_first = int'(h.credit_class);
    for (int c = 0; c < NC; c++)
    if (hdrs_since_class[c] > max_hdr_gap) max_hdr_gap = hdrs_since_class[c];

    // mode switch bookkeeping
    if (expect_switch_at >= 0) begin
      if (flits - 1 < expect_switch_at && {flit_width, flit_fec} == {expect_mode.width, expect_mode.fec} &&
          {flit_width, flit_fec} != {tx_mode_at_ctrl.width, tx_mode_at_ctrl.fec})
        fail("flit in the new mode before the switch slot");
      if (flits - 1 == expect_switch_at) begin
        if ({flit_width, flit_fec} != {expect_mode.width, expect_mode.fec})
          fail("switch slot not in the new mode");
        expect_switch_at = -1;
      end
    end

    // CRC and parity words are zero
    for (int w = bulk_end + 1; w < 64; w++)
    if (flit[w] != '0) fail($sformatf("word %0d beyond the bulk end", w));

    // LL
    first = 1;
    if (h.ll) begin
      kd_ll_desc_t d;
      int tag;
      int len;
      logic [LL_W-1:0] data;
      ll_flits++;
      first = 16;
      d = kd_ll_desc_t'(flit[1]);
      if (ll_tag_q.size() == 0) begin
        fail("LL in a flit with none taken");
      end else begin
        tag  = ll_tag_q.pop_front();
        len  = ll_len_q.pop_front();
        data = ll_data_q.pop_front();
        void'(ll_take_cycle_q.pop_front());
        if (int'(d.tag) != tag || int'(d.length) != len) fail("LL descriptor");
        check_ll_number(d, ll_num_q.pop_front(), "beat 0");
        for (int j = 2; j < 16; j++) if (flit[j] != data[32*(j-2)+:32]) fail("LL data");
        if (h.ftype == FT_CONTROL) fail("LL in a control flit");
      end
      ll_seen++;
    end

    if (h.ftype == FT_CONTROL) begin
      kd_seg_hdr_t   s;
      kd_ctrl_word_t cw;
      control_flits++;
      s  = kd_seg_hdr_t'(flit[1]);
      cw = kd_ctrl_word_t'(flit[2]);
      if (s.kind != SK_CONTROL || s.length != 8'd4) fail("control segment header");
      if (cw.slots_left != 8'(SWITCH_SLOTS - int'(cw.index))) fail("control slots left");
      if (cw.index == 2'd0) begin
        expect_switch_at = flits - 1 + SWITCH_SLOTS;
        expect_mode = cw.mode;
        tx_mode_at_ctrl.width = flit_width;
        tx_mode_at_ctrl.fec = flit_fec;
      end
      first = 3;
      if (h.seq != '0) fail("control flit with a sequence number");
    end

    if (payload) begin
      payload_flits++;
      if (h.seq != exp_seq) fail($sformatf("sequence %0d, expected %0d", h.seq, exp_seq));
      exp_seq = h.seq + 1'b1;
    end else if (h.ftype == FT_IDLE) begin
      idle_flits++;
      if (h.seq != '0) fail("idle flit with a sequence number");
    end

    // walk the bulk area
    for (int b = 0; b < 4; b++) begin
      hdrs_in_beat[b] = 0;
      for (int c = 0; c < NC; c++) begin
        frags_in_beat[b][c] = 0;
        cont_in_beat[b][c]  = 0;
      end
    end
    for (int c = 0; c < NC; c++) lines_in_flit[c] = 0;
    pos = first;
    nsegs = 0;
    pad_seen = 0;
    while (pos <= bulk_end) begin
      kd_seg_hdr_t s;
      int words;
      s = kd_seg_hdr_t'(flit[pos]);
      if (pos == SPLIT_WORD) hdr_at_split = 1;
      if (trace)
        $display("cycle %0d flit %0d seq %0d word %0d kind %0d som %0d eom %0d length %0d", cycle, flits,
                 h.seq, pos, s.kind, s.som, s.eom, s.length);
      if (s.rsvd != '0 || s.rsvd_b != '0) fail("segment header reserved bits");
      if (s.kind == SK_NULL) begin
        words = int'(s.length);
        if (s.som || s.eom) fail("null segment with SOM or EOM");
        // a null that runs to the bulk end after the packed end is the pad; it is the third header allowed
        if (pos + words == bulk_end && hdrs_in_beat[pos/16] == 2) pad_seen = 1;
        else hdrs_in_beat[pos/16]++;
        if (payload) pad_nulls += words + 1;
      end else if (s.kind[3]) begin
        int c;
        int bytes;
        c = int'(s.kind[2:0]);
        bytes = int'(s.length);
        words = (bytes + 3) / 4;
        nsegs++;
        hdrs_in_beat[pos/16]++;
        for (int b = (pos + 1) / 16; b <= (pos + words) / 16 && b < 4; b++) begin
          frags_in_beat[b][c]++;
          if (b > pos / 16) cont_in_beat[b][c] = 1;
        end
        if (!payload) fail("bulk segment in a flit that is not payload");
        if (bytes == 0 || bytes > 244) fail("bulk segment length");
        if (!s.eom && (bytes % 4) != 0) fail("partial word without EOM");
        // every message ends with exactly one EOM, on its last byte
        if (s.som && rx_off[c] != 0)
          fail($sformatf("class %0d message %0d ended without EOM after %0d bytes", c, rx_msg[c], rx_off[c]));
        else if (!s.som && rx_off[c] == 0)
          fail($sformatf("class %0d message %0d starts without SOM", c, rx_msg[c]));
        if (exp_len[c].size() == 0) begin
          fail($sformatf("class %0d data with no message queued", c));
        end else begin
          int len;
          len = exp_len[c][0];
          for (int k = 0; k < bytes; k++) begin
            logic [7:0] got;
            int w;
            w   = pos + 1 + k / 4;
            got = flit[w][8*(k%4)+:8];
            if (got != msg_byte(c, rx_msg[c], rx_off[c] + k)) begin
              fail($sformatf("class %0d message %0d byte %0d", c, rx_msg[c], rx_off[c] + k));
              break;
            end
          end
          // lines: written when a word fills a line or ends the message
          for (int k = 0; k < words; k++) begin
            int lw;
            lw = rx_off[c] / 4 + k;
            if ((lw % 16) == 0) begin
              used_lines[c]++;
              started_lines[c]++;
              free_due[c].push_back(cycle + credit_delay);
              if (used_lines[c] > int'(class_buf_lines(kd_class_e'(c))))
                fail($sformatf("class %0d credit overrun", c));
            end
            if ((lw % 16) == 15 || (s.eom && k == words - 1)) lines_in_flit[c]++;
          end
          rx_off[c] += bytes;
          rx_words[c] += words;
          data_bytes += bytes;
          if (s.eom) begin
            if (rx_off[c] != len)
              fail($sformatf("class %0d message length %0d, expected %0d", c, rx_off[c], len));
            void'(exp_len[c].pop_front());
            rx_msg[c]++;
            rx_off[c] = 0;
          end else if (rx_off[c] >= len) begin
            fail($sformatf("class %0d message %0d reached its %0d bytes without EOM", c, rx_msg[c], len));
          end
        end
      end else if (s.kind == SK_LL_WIN) begin
        kd_ll_desc_t d;
        int tag;
        int len;
        logic [LL_W-1:0] data;
        words = int'(s.length);
        hdrs_in_beat[pos/16]++;
        if (pos != SPLIT_WORD || words != WIN_WORDS || !split_format || flit_width != WIDTH_X8)
          fail($sformatf("LL window at word %0d, length %0d", pos, words));
        ll_flits++;
        d = kd_ll_desc_t'(flit[pos+1]);
        if (ll_tag_q.size() == 0) begin
          fail("LL window with none taken");
        end else begin
          tag  = ll_tag_q.pop_front();
          len  = ll_len_q.pop_front();
          data = ll_data_q.pop_front();
          void'(ll_take_cycle_q.pop_front());
          if (int'(d.tag) != tag || int'(d.length) != len) fail("LL window descriptor");
          check_ll_number(d, ll_num_q.pop_front(), "window");
          for (int j = 2; j < 16; j++) if (flit[pos+j] != data[32*(j-2)+:32]) fail("LL window data");
        end
        ll_seen++;
      end else begin
        fail($sformatf("segment kind %0d at word %0d", s.kind, pos));
        break;
      end
      pos = pos + 1 + words;
    end
    if (split_format && !hdr_at_split) fail("no segment header at word 32");
    if (pos != bulk_end + 1) fail($sformatf("bulk area not tiled: ends at %0d", pos - 1));
    for (int b = 0; b < 4; b++) begin
      if (hdrs_in_beat[b] > 2) begin
        fail($sformatf("%0d headers in beat %0d", hdrs_in_beat[b], b));
        if (errors < 3) for (int w = 0; w < 64; w++) $display("  word %0d %08x", w, flit[w]);
      end
      for (int c = 0; c < NC; c++) begin
        if (frags_in_beat[b][c] > 2)
          fail($sformatf("%0d fragments of class %0d in beat %0d", frags_in_beat[b][c], c, b));
        if (frags_in_beat[b][c] == 2 && cont_in_beat[b][c]) cont_pair_beats++;
      end
    end
    for (int c = 0; c < NC; c++)
    if (lines_in_flit[c] > 4) fail($sformatf("class %0d wrote %0d lines", c, lines_in_flit[c]));
    if (payload && nsegs == 0) fail("payload flit without bulk");
  endfunction

  int   ll_take_to_beat_max = 0;

  // BEAT MONITOR
  logic nak_sent_d;
  always @(posedge clk) nak_sent_d <= nak_sent;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && beat_valid) begin
      flit[16*beat_idx+:16] = beat;
      if (beat_idx == 2'd0) begin
        kd_hdr_t h0;
        h0 = kd_hdr_t'(beat[31:0]);
        flit_fec = fec;
        flit_width = width;
        if (h0.ll) begin
          int d;
          if (ll_take_cycle_q.size() == 0) fail("LL bit with no take");
          else begin
            d = cycle - ll_take_cycle_q[0];
            if (d != 2) fail($sformatf("LL take to beat 0 took %0d cycles", d));
            if (d > ll_take_to_beat_max) ll_take_to_beat_max = d;
          end
        end
        if (h0.nak != nak_sent_d) fail("NAK bit and o_nak_sent disagree");
      end
      if (beat_idx == 2'(WIN_BEAT) && width == WIDTH_X8 && beat[3:0] == SK_LL_WIN) begin
        int d;
        if (ll_take_cycle_q.size() == 0) fail("LL window with no take");
        else begin
          // a message taken for beat 0 of this flit is still queued ahead of the window's
          d = cycle - ll_take_cycle_q[ll_take_cycle_q.size()-1];
          if (d != 2) fail($sformatf("LL take to beat 2 took %0d cycles", d));
        end
      end
      if (width == WIDTH_X16 && beat_idx != 2'd0 && beat_cycle[beat_idx-1] != cycle - 1)
        fail("x16 beats not back to back");
      if (width == WIDTH_X8 && beat_idx != 2'd0 && beat_cycle[beat_idx-1] != cycle - 2)
        fail("x8 beats not two apart");
      beat_cycle[beat_idx] = cycle;
      if (beat_idx == 2'd3) check_flit();
    end
  end

  // SERVICE WAIT
  // A class is ready while it has words in its queue and credit for at least two flits of lines, as
  // the testbench sees its own credit reports. Each slot decided while it is ready counts as a miss
  // until words of the class are taken, so the count at a take is the slot that placed it.
  localparam int unsigned READY_LINES = 2 * MAX_LINES_PER_FLIT;

  int queued_words[NC];
  int reported_freed[NC];
  int miss[NC];
  int wait_max[NC];

  function automatic bit class_ready(int c);
    int credit;
    credit = int'(class_buf_lines(kd_class_e'(c))) - ((started_lines[c] - reported_freed[c]) & 255);
    return queued_words[c] > 0 && credit >= int'(READY_LINES);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || init) begin
      for (int c = 0; c < NC; c++) begin
        queued_words[c] = 0;
        started_lines[c] = 0;
        reported_freed[c] = 0;
        miss[c] = 0;
      end
    end else begin
      if (u_dut.u_slot.dec) begin
        if (trace_wrr) begin
          string l;
          l = $sformatf("DBG %0d turn %0d", cycle, u_dut.u_plan.var_r.turn);
          for (int c = 0; c < NC; c++)
            l = {l, $sformatf(" [%0d q%0d m%0d o%0d f%0d cr%0d tb%0d]", c, queued_words[c], miss[c],
                              u_dut.u_plan.var_r.offer[c].cur.words,
                              u_dut.u_plan.var_r.offer[c].fresh.words, u_dut.u_plan.var_r.credit[c],
                              int'(class_buf_lines(kd_class_e'(c))) - ((started_lines[c] - reported_freed[c]) & 255))};
          $display("%s", l);
        end
        for (int c = 0; c < NC; c++) miss[c] = class_ready(c) ? miss[c] + 1 : 0;
      end
      for (int c = 0; c < NC; c++) begin
        if (take_en && take[c] != 5'd0) begin
          if (miss[c] > wait_max[c]) wait_max[c] = miss[c];
          miss[c] = 0;
        end
        if (cls_valid[c] && cls_ready[c]) queued_words[c] += (int'(cls_line[c].bytes) + 4) / 4;
        if (take_en) queued_words[c] -= int'(take[c]);
      end
      if (peer_credit_valid) reported_freed[peer_credit_class] = int'(peer_credit_count);
    end
  end

  function automatic void wait_clear();
    for (int c = 0; c < NC; c++) wait_max[c] = 0;
  endfunction

  // Longest wait of any class since the last clear, in slots
  function automatic int wait_report(string what);
    int worst;
    string line;
    worst = 0;
    line = "";
    for (int c = 0; c < NC; c++) begin
      int longest;
      longest = (miss[c] > wait_max[c]) ? miss[c] : wait_max[c];
      line = {line, $sformatf(" %0d", longest)};
      if (longest > worst) worst = longest;
    end
    $display("WAIT %s: slots to placement per class%s, worst %0d", what, line, worst);
    return worst;
  endfunction

  // Stored beats match the sent payload beats
  always @(posedge clk) begin
    if (rst_n && st_valid && beat_valid) begin
      if (st_data != beat || st_idx != beat_idx) fail("stored beat differs from the sent beat");
    end
  end

  // PHASES
  task automatic do_reset();
    rst_n  <= 1'b0;
    tx_en  <= 1'b0;
    init   <= 1'b0;
    abort  <= 1'b0;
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
      src_off[c] = 0;
      src_new_msg(c);
      hdrs_since_class[c] = 0;
    end
    ll_tag_q.delete();
    ll_len_q.delete();
    ll_data_q.delete();
    ll_take_cycle_q.delete();
    ll_num_q.delete();
    exp_seq = '0;
    expect_switch_at = -1;
    rst_n <= 1'b1;
    @(posedge clk);
    if (cls_ready != '0) fail("ready in the first cycle after reset");
    @(posedge clk);
    init <= 1'b1;
    @(posedge clk);
    init <= 1'b0;
  endtask

  // Mode switch under traffic, checked against the transmit mode once done
  task automatic switch_mode(kd_mode_t m);
    sw_mode <= m;
    sw_req  <= 1'b1;
    @(posedge clk);
    sw_req <= 1'b0;
    wait (sw_done);
    @(posedge clk);
    if (tx_mode != sw_mode) fail("mode after switch");
  endtask

  task automatic link_up(kd_mode_t m);
    mode  <= m;
    tx_en <= 1'b1;
    @(posedge clk);
  endtask

  // Wait until every class queue and the pipeline are empty
  task automatic drain();
    int n;
    quiet = 1;
    n = 0;
    while (n < 20000) begin
      bit empty;
      @(posedge clk);
      empty = 1;
      for (int c = 0; c < NC; c++) if (exp_len[c].size() != 0 || src_off[c] != 0) empty = 0;
      if (empty) break;
      n++;
    end
    repeat (40) @(posedge clk);
    quiet = 0;
    for (int c = 0; c < NC; c++) begin
      if (exp_len[c].size() != 0)
        fail($sformatf("class %0d has %0d messages undelivered", c, exp_len[c].size()));
    end
  endtask

  task automatic measure(int cycles, output real eff, output int words[NC]);
    longint d0;
    longint s0;
    int w0[NC];
    d0 = data_bytes;
    s0 = slot_bytes;
    for (int c = 0; c < NC; c++) w0[c] = rx_words[c];
    repeat (cycles) @(posedge clk);
    eff = real'(data_bytes - d0) / real'(slot_bytes - s0);
    for (int c = 0; c < NC; c++) words[c] = rx_words[c] - w0[c];
  endtask

  function automatic void traffic(logic [NC-1:0] on, int min_b, int max_b);
    cls_on = on;
    for (int c = 0; c < NC; c++) begin
      msg_min[c] = min_b;
      msg_max[c] = max_b;
    end
  endfunction

  function automatic int weight_of(logic [31:0] weights, int c);
    return (weights[4*c+:4] == 4'd0) ? 1 : int'(weights[4*c+:4]);
  endfunction

  // Shares of the saturated classes in on, against their weights. A class in bound is held by its
  // own credit: it is first measured alone, and its share is the smaller of its weight share and
  // what it reaches alone. The other classes share the rest by weight.
  task automatic wrr_case(logic [NC-1:0] on, logic [31:0] weights, int min_b, int max_b, int cycles,
                          logic [NC-1:0] bound = '0);
    real case_eff;
    int case_words[NC];
    int alone_words[NC];
    int total_w;
    int free_w;
    int total_words;
    real bound_share;
    int bad;
    wrr_weights = weights;
    if (bound != '0) begin
      traffic(bound, min_b, max_b);
      repeat (1000) @(posedge clk);
      measure(cycles, case_eff, alone_words);
    end
    traffic(on, min_b, max_b);
    repeat (1000) @(posedge clk);
    measure(cycles, case_eff, case_words);
    total_w = 0;
    free_w = 0;
    total_words = 0;
    for (int c = 0; c < NC; c++) begin
      if (on[c]) begin
        total_w += weight_of(weights, c);
        if (!bound[c]) free_w += weight_of(weights, c);
        total_words += case_words[c];
      end
    end
    bound_share = 0.0;
    for (int c = 0; c < NC; c++) if (on[c] && bound[c]) bound_share += real'(case_words[c]) / real'(total_words);
    bad = 0;
    for (int c = 0; c < NC; c++) begin
      real share;
      real want;
      if (!on[c]) begin
        if (case_words[c] != 0) fail($sformatf("WRR idle class %0d sent %0d words", c, case_words[c]));
        continue;
      end
      share = real'(case_words[c]) / real'(total_words);
      if (bound[c]) begin
        real alone;
        alone = real'(alone_words[c]) / real'(total_words);
        want  = real'(weight_of(weights, c)) / real'(total_w);
        if (alone < want) want = alone;
        $display("WRR %h classes %b: class %0d share %0.3f target %0.3f (weight share %0.3f, alone %0.3f)",
                 weights, on, c, share, want, real'(weight_of(weights, c)) / real'(total_w), alone);
      end else begin
        want = (1.0 - bound_share) * real'(weight_of(weights, c)) / real'(free_w);
        $display("WRR %h classes %b: class %0d share %0.3f target %0.3f", weights, on, c, share, want);
      end
      if (share < want * 0.9 || share > want * 1.1) bad++;
    end
    if (bad != 0) fail($sformatf("WRR shares of %0d classes off by more than 10%% with weights %h", bad, weights));
    drain();
  endtask

  // Service bound: the classes in first_on run first, then those in then_on compete, and the waits of
  // every class are taken over the second phase. A class waits at most for one turn of every other
  // competing class, and a turn of weight w lasts up to ceil(64 w / B) + 2 slots, where B is the least
  // a flit gives its holder in the mode and LL use of the case. Two slots more cover the planning ahead.
  localparam int TARGET_SLOTS = 8;
  int bound_over_target = 0;
  int bound_least;

  // Bulk words after the headers of the holder's run (one per region and one for its next message),
  // and never fewer than the 49 words a class places before a fifth line would be written
  function automatic int least_words(kd_mode_t mode, bit ll, bit window);
    int bulk_end;
    int area;
    int regions;
    bulk_end = 62 - int'(fec_t(mode.fec));
    area = bulk_end - (ll ? 15 : 0) - ((mode.width == WIDTH_X8 && window) ? 16 : 0);
    regions = (mode.width == WIDTH_X8) ? 2 : 1;
    return (area - regions - 1 < 49) ? area - regions - 1 : 49;
  endfunction

  function automatic int turn_slots(logic [31:0] weights, int c);
    return (64 * weight_of(weights, c) + bound_least - 1) / bound_least + 2;
  endfunction

  function automatic int bound_slots(logic [31:0] weights, logic [NC-1:0] on, int c);
    int slots;
    slots = 2;
    for (int i = 0; i < NC; i++) if (on[i] && i != c) slots += turn_slots(weights, i);
    return slots;
  endfunction

  // Beside a holder that waits for credit, the rest of its turn adds one turn of its own
  function automatic int stall_bound_slots(logic [31:0] weights, logic [NC-1:0] on, int c, int hold);
    return bound_slots(weights, on, c) + turn_slots(weights, hold);
  endfunction

  task automatic bound_case(string what, logic [31:0] weights, logic [NC-1:0] first_on,
                            logic [NC-1:0] then_on, int min_b, int max_b);
    int worst;
    wrr_weights = weights;
    traffic(first_on, min_b, max_b);
    repeat (20000) @(posedge clk);
    wait_clear();
    traffic(then_on, min_b, max_b);
    repeat (20000) @(posedge clk);
    worst = wait_report($sformatf("%s, weights %h, classes %b then %b", what, weights, first_on, then_on));
    if (worst > TARGET_SLOTS) bound_over_target++;
    for (int c = 0; c < NC; c++) begin
      int longest;
      longest = (miss[c] > wait_max[c]) ? miss[c] : wait_max[c];
      if (then_on[c] && longest > bound_slots(weights, then_on, c))
        fail($sformatf("class %0d waited %0d slots, bound %0d (%s)", c, longest,
                       bound_slots(weights, then_on, c), what));
    end
  endtask

  // CREDIT STALLS
  // Each round stops the credit of class hold. With wait_turn the stall is counted once hold has
  // kept the turn with words queued and no credit for SETTLE_CYCLES, after the charges of its last
  // words. A round in which its credit ran out outside its turn, or its last words spent its
  // deficit, is let go and started again. After stall cycles every line due is freed, and the next
  // window cycles, in which every class competes, are measured.
  localparam int SETTLE_CYCLES = 8;

  function automatic bit turn_waits(int hold);
    return int'(u_dut.u_plan.var_r.turn) == hold && u_dut.u_plan.var_r.offer[hold].queued &&
        u_dut.u_plan.var_r.offer[hold].bound.words == 8'd0;
  endfunction

  int stall_lines[NC];  // lines a class had free at the stall starts, and lines freed during the stalls

  task automatic stall_rounds(int hold, bit wait_turn, int stall, int window, int rounds,
                              output int stall_words[NC], output int window_words[NC],
                              output int held, output int deepest);
    int r;
    int retries;
    for (int c = 0; c < NC; c++) begin
      stall_words[c]  = 0;
      window_words[c] = 0;
    end
    held = 0;
    deepest = 0;
    r = 0;
    retries = 0;
    while (r < rounds) begin
      int w0[NC];
      int n;
      int steady;
      credit_stop[hold] = 1'b1;
      n = 0;
      steady = 0;
      while (wait_turn && n < 5000 && steady < SETTLE_CYCLES) begin
        @(posedge clk);
        n++;
        steady = turn_waits(hold) ? steady + 1 : 0;
      end
      if (wait_turn && steady < SETTLE_CYCLES) begin
        credit_stop[hold] = 1'b0;
        retries++;
        if (retries > rounds) begin
          fail($sformatf("class %0d never waited for credit with the turn in %0d tries", hold, retries));
          break;
        end
        repeat (500) @(posedge clk);
        continue;
      end
      for (int c = 0; c < NC; c++) begin
        w0[c] = rx_words[c];
        stall_lines[c] += int'(class_buf_lines(kd_class_e'(c))) - used_lines[c] - freed_total[c];
      end
      repeat (stall) begin
        @(posedge clk);
        for (int c = 0; c < NC; c++) begin
          if (c != hold && $signed(u_dut.u_plan.var_r.deficit[c]) < deepest)
            deepest = $signed(u_dut.u_plan.var_r.deficit[c]);
        end
      end
      for (int c = 0; c < NC; c++) begin
        stall_words[c] += rx_words[c] - w0[c];
        stall_lines[c] += freed_total[c];
      end
      if (turn_waits(hold)) held++;
      credit_stop[hold] = 1'b0;
      for (int c = 0; c < NC; c++) w0[c] = rx_words[c];
      repeat (window) @(posedge clk);
      for (int c = 0; c < NC; c++) window_words[c] += rx_words[c] - w0[c];
      r++;
    end
    if (wait_turn) $display("STALL class %0d: %0d rounds let go before the stall began", hold, retries);
  endtask

  // Shares in the windows after the stalls, against the share rule: hold gets the smaller of its
  // weight share and what it reaches alone in the same windows, and the others share the rest by
  // weight. The shares of the other classes during the stalls are printed, and checked against
  // their weights with check_during.
  task automatic stall_case(logic [NC-1:0] on, logic [31:0] weights, int hold, int stall, int window,
                            int rounds, bit check_during = 1'b0);
    int alone_words[NC];
    int stall_words[NC];
    int window_words[NC];
    int unused[NC];
    int held;
    int deepest;
    int total_words;
    int stall_total;
    int free_w;
    int total_w;
    real hold_share;
    int bad;
    int bad_during;
    wrr_weights = weights;
    traffic(NC'(1) << hold, 512, 512);
    repeat (1000) @(posedge clk);
    stall_rounds(hold, 1'b0, stall, window, rounds, unused, alone_words, held, deepest);
    traffic(on, 512, 512);
    repeat (1000) @(posedge clk);
    stall_rounds(hold, 1'b1, stall, window, rounds, stall_words, window_words, held, deepest);
    total_words = 0;
    stall_total = 0;
    total_w = 0;
    free_w = 0;
    for (int c = 0; c < NC; c++) begin
      if (!on[c]) continue;
      total_words += window_words[c];
      total_w += weight_of(weights, c);
      if (c != hold) begin
        free_w += weight_of(weights, c);
        stall_total += stall_words[c];
      end
    end
    $display("STALL %h classes %b: class %0d waited for credit with the turn at the end of %0d of %0d stalls of %0d cycles, deepest debt %0d words",
             weights, on, hold, held, rounds, stall, -deepest);
    if (held != rounds) fail($sformatf("class %0d lost the turn in %0d stalls", hold, rounds - held));
    hold_share = real'(window_words[hold]) / real'(total_words);
    bad = 0;
    bad_during = 0;
    for (int c = 0; c < NC; c++) begin
      real share;
      real want;
      if (!on[c]) continue;
      share = real'(window_words[c]) / real'(total_words);
      if (c == hold) begin
        real alone;
        alone = real'(alone_words[c]) / real'(total_words);
        want  = real'(weight_of(weights, c)) / real'(total_w);
        if (alone < want) want = alone;
        $display("STALL %h classes %b: class %0d share %0.3f target %0.3f after the stalls (alone %0.3f)",
                 weights, on, c, share, want, alone);
      end else begin
        real during;
        real during_want;
        during = real'(stall_words[c]) / real'(stall_total);
        during_want = real'(weight_of(weights, c)) / real'(free_w);
        if (during < during_want * 0.9 || during > during_want * 1.1) bad_during++;
        want = (1.0 - hold_share) * real'(weight_of(weights, c)) / real'(free_w);
        $display("STALL %h classes %b: class %0d share %0.3f target %0.3f after the stalls, %0.3f against %0.3f during them",
                 weights, on, c, share, want, during, during_want);
      end
      if (share < want * 0.9 || share > want * 1.1) bad++;
    end
    if (bad != 0)
      fail($sformatf("shares of %0d classes after credit stalls off by more than 10%% with weights %h", bad, weights));
    if (check_during && bad_during != 0)
      fail($sformatf("shares of %0d classes during credit stalls off by more than 10%% with weights %h", bad_during,
                     weights));
    drain();
  endtask

  // Hold class hold out of credit until it keeps the turn with words queued for SETTLE_CYCLES.
  // A round in which its credit ran out outside its turn is let go and started again.
  task automatic stall_holder(int hold, output bit ok);
    int tries;
    ok = 0;
    tries = 0;
    while (!ok && tries < 80) begin
      int n;
      int steady;
      credit_stop[hold] = 1'b1;
      n = 0;
      steady = 0;
      while (n < 5000 && steady < SETTLE_CYCLES) begin
        @(posedge clk);
        n++;
        steady = turn_waits(hold) ? steady + 1 : 0;
      end
      if (steady >= SETTLE_CYCLES) begin
        ok = 1;
      end else begin
        credit_stop[hold] = 1'b0;
        tries++;
        repeat (200 + $urandom % 800) @(posedge clk);
      end
    end
    if (!ok) fail($sformatf("class %0d never waited for credit with the turn in %0d tries", hold, tries));
  endtask

  function automatic int longest_wait(int c);
    return (miss[c] > wait_max[c]) ? miss[c] : wait_max[c];
  endfunction

  // Service bound beside a stalled holder: class late, of weight 1, has nothing queued when the first
  // fill turn passes it, and starts right after. Each round gives the holder its credit back after a
  // different delay, so that it returns during the fill turns of different classes.
  task automatic bound_stall_case(logic [31:0] weights, int hold, int late, int first_delay, int step,
                                  int rounds);
    int worst;
    int limit;
    wrr_weights = weights;
    limit = stall_bound_slots(weights, '1, late, hold);
    worst = 0;
    for (int r = 0; r < rounds; r++) begin
      bit ok;

      // every queue empty and every deficit dropped, then all classes but late saturate
      traffic(~(NC'(1) << late), 512, 512);
      repeat (3000) @(posedge clk);
      stall_holder(hold, ok);
      if (!ok) break;
      repeat (8) @(posedge clk);
      wait_clear();
      cls_on[late] = 1'b1;
      repeat (first_delay + r * step) @(posedge clk);
      credit_stop[hold] = 1'b0;
      repeat (4000) @(posedge clk);
      $display("STALL BOUND round %0d: holder credit back after %0d cycles, class %0d waited %0d slots, bound %0d",
               r, first_delay + r * step, late, longest_wait(late), limit);
      if (longest_wait(late) > worst) worst = longest_wait(late);
      drain();
    end
    $display("RESULT service bound beside a credit stall: class %0d waited at most %0d slots, bound %0d", late,
             worst, limit);
    if (worst > limit) fail($sformatf("class %0d waited %0d slots beside a credit stall, bound %0d", late, worst, limit));
  endtask

  // A filling class whose peer frees its lines at a fixed rate below its weight share beside a
  // stalled holder. It gets what its credit allows (lines free at each stall start and lines freed
  // during the stalls), and the other filling class the rest.
  task automatic fill_credit_case(logic [NC-1:0] on, logic [31:0] weights, int hold, int bound_class,
                                  int rate, int stall, int window, int rounds);
    int stall_words[NC];
    int window_words[NC];
    int held;
    int deepest;
    int total;
    int free_w;
    real capacity;
    real want_bound;
    wrr_weights = weights;
    traffic(on, 512, 512);
    free_rate[bound_class] = rate;
    repeat (1000) @(posedge clk);
    for (int c = 0; c < NC; c++) stall_lines[c] = 0;
    stall_rounds(hold, 1'b1, stall, window, rounds, stall_words, window_words, held, deepest);
    free_rate[bound_class] = 0;
    if (held != rounds) fail($sformatf("class %0d lost the turn in %0d stalls", hold, rounds - held));
    total = 0;
    free_w = 0;
    for (int c = 0; c < NC; c++) begin
      if (!on[c] || c == hold) continue;
      total += stall_words[c];
      free_w += weight_of(weights, c);
    end
    capacity = 16.0 * real'(stall_lines[bound_class]);
    want_bound = real'(total) * real'(weight_of(weights, bound_class)) / real'(free_w);
    if (capacity < want_bound) want_bound = capacity;
    for (int c = 0; c < NC; c++) begin
      real want;
      if (!on[c] || c == hold) continue;
      if (c == bound_class) want = want_bound;
      else want = (real'(total) - want_bound) * real'(weight_of(weights, c)) /
          real'(free_w - weight_of(weights, bound_class));
      $display("FILL CREDIT %h: class %0d placed %0d words during the stalls, target %0.0f (class %0d had credit for %0.0f words)",
               weights, c, stall_words[c], want, bound_class, capacity);
      if (real'(stall_words[c]) < want * 0.9 || real'(stall_words[c]) > want * 1.1)
        fail($sformatf("class %0d placed %0d words during the stalls, target %0.0f", c, stall_words[c], want));
    end
    drain();
  endtask

  // Every class out of credit: the holder waits, then the other classes lose their credit too and
  // nothing is placed for a while. Their credit returns one class at a time, the holder's last. The
  // wait of every class from its credit return is taken against the bound beside a credit stall.
  task automatic stall_all_case(logic [NC-1:0] on, logic [31:0] weights, int hold, int gap, int rounds);
    int worst[NC];
    int others[$];
    wrr_weights = weights;
    traffic(on, 512, 512);
    repeat (3000) @(posedge clk);
    for (int c = 0; c < NC; c++) begin
      worst[c] = 0;
      if (on[c] && c != hold) others.push_back(c);
    end
    for (int r = 0; r < rounds; r++) begin
      bit ok;
      int n;
      int quiet_cycles;
      stall_holder(hold, ok);
      if (!ok) break;
      foreach (others[i]) credit_stop[others[i]] = 1'b1;

      // wait for 40 cycles in a row without a placement
      n = 0;
      quiet_cycles = 0;
      while (n < 10000 && quiet_cycles < 40) begin
        @(posedge clk);
        n++;
        quiet_cycles = (!take_en || (take == '0)) ? quiet_cycles + 1 : 0;
      end
      if (quiet_cycles < 40) fail("classes still placed words with their credit stopped");
      wait_clear();
      for (int k = 0; k < others.size(); k++) begin
        credit_stop[others[(r+k)%others.size()]] = 1'b0;
        repeat (gap) @(posedge clk);
      end
      credit_stop[hold] = 1'b0;
      repeat (3000) @(posedge clk);
      for (int c = 0; c < NC; c++) begin
        if (!on[c]) continue;
        if (longest_wait(c) > worst[c]) worst[c] = longest_wait(c);
      end
      void'(wait_report($sformatf("stall of every class, round %0d", r)));
    end
    for (int c = 0; c < NC; c++) begin
      if (!on[c]) continue;
      $display("RESULT stall of every class: class %0d waited at most %0d slots, bound %0d", c, worst[c],
               stall_bound_slots(weights, on, c, hold));
      if (worst[c] > stall_bound_slots(weights, on, c, hold))
        fail($sformatf("class %0d waited %0d slots after its credit returned, bound %0d", c, worst[c],
                       stall_bound_slots(weights, on, c, hold)));
    end
    drain();
  endtask

  kd_mode_t m;
  real eff;
  int words[NC];
  int single_channel;
  string test_name;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "link_tx_packer";
    trace = $test$plusargs("TRACE");
    trace_wrr = $test$plusargs("TRACE_WRR");
    single_channel = (test_name == "link_tx_packer_1ch");
    void'($urandom(seed));
    wrr_weights = 32'h1111_1111;
    gap_pct = 0;
    ll_pct = 0;
    credit_delay = 40;
    hold_pct = 0;
    ack_pct = 100;
    quiet = 0;
    credit_manual = 1'b0;
    credit_stop = '0;
    for (int c = 0; c < NC; c++) begin
      free_rate[c] = 0;
      free_budget[c] = 0;
    end
    tie_armed = 1'b0;
    tie_class = 0;
    tie_first = -1;
    traffic('0, 64, 64);
    tx_en = 1'b0;
    init = 1'b0;
    abort = 1'b0;
    sw_req = 1'b0;
    mode = '0;
    sw_mode = '0;

    if (test_name == "link_tx_wrr") begin
      // weighted round robin shares, saturated classes, 16 parity
      do_reset();
      credit_delay = 20;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      wrr_case(8'b1111_0000, 32'h1248_0000, 512, 512, 30000);
      wrr_case('1, 32'h2222_2222, 64, 1024, 40000);
      wrr_case('1, 32'h0123_4567, 512, 512, 40000);
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_ratio") begin
      // a lighter class ahead of heavier ones, or after idle classes
      do_reset();
      credit_delay = 20;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      wrr_case(8'b0000_0011, 32'h0000_00f1, 512, 512, 30000, 8'b0000_0010);
      wrr_case(8'b1000_0001, 32'hf000_0001, 512, 512, 30000);
      wrr_case(8'b1110_0000, 32'h8420_0000, 512, 512, 30000);
      wrr_case(8'b1111_0000, 32'h5432_0000, 512, 512, 30000);
      wrr_case(8'b0101_0101, 32'h0305_0709, 256, 256, 30000);
      wrr_case('1, 32'h1111_11f1, 512, 512, 40000, 8'b0000_0010);
      // a light class joins a heavier one that ran alone
      wrr_weights = 32'h0004_0001;
      traffic(8'b0001_0000, 256, 1024);
      repeat (20000) @(posedge clk);
      wrr_case(8'b0001_0001, 32'h0004_0001, 256, 1024, 30000);
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_stall") begin
      // a holder that runs out of credit keeps the turn while two or three classes fill beside it
      do_reset();
      credit_delay = 20;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      stall_case(8'b1111_0000, 32'h222f_0000, 4, 2000, 1500, 20);
      stall_case(8'b0111_0000, 32'h024f_0000, 4, 2000, 1500, 20);
      stall_case(8'b0111_0010, 32'h0222_00f0, 1, 2000, 1500, 20);
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_stall_fill") begin
      // classes of unequal weights that fill beside a holder waiting for credit
      do_reset();
      credit_delay = 20;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      stall_case(8'b0111_0000, 32'h024f_0000, 4, 2000, 1500, 20, 1'b1);
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_bound_stall") begin
      // a light class that starts after the first fill turn passed it, beside a stalled heavy holder
      do_reset();
      credit_delay = 20;
      ll_pct = 100;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      bound_least = least_words(m, 1'b1, 1'b0);
      bound_stall_case(32'hffff_ff1f, 0, 1, 250, 90, 10);
      ll_pct = 0;
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_bound_x8") begin
      // x8 with LL messages in beat 0 and the window of every flit
      do_reset();
      credit_delay = 20;
      ll_pct = 100;
      m = '{WIDTH_X8, FEC_P16};
      link_up(m);
      bound_least = least_words(m, 1'b1, 1'b1);
      bound_case("light class 0 joins seven heaviest at x8", 32'hffff_fff1, 8'b1111_1110, 8'b1111_1111, 512,
                 512);
      bound_case("light class 1 joins seven heaviest at x8", 32'hffff_ff1f, 8'b1111_1101, 8'b1111_1111, 512,
                 512);
      traffic('1, 512, 512);
      drain();
      ll_pct = 0;
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_long_x8") begin
      // Stream messages around the 255-word cap of an offer bound, at x8 with LL in beat 0 and the
      // window of every flit. One channel alone keeps its own offer from pass to pass, so credit
      // that arrives in between grows the bound, and the credit delays move the arrivals across the
      // flit phases.
      do_reset();
      ll_pct = 100;
      m = '{WIDTH_X8, FEC_P16};
      link_up(m);
      for (int r = 0; r < 6; r++) begin
        credit_delay = 20 + 37 * r;
        traffic(8'b0001_0000, 1024, 1024);
        repeat (6000) @(posedge clk);
        traffic(8'b0001_0000, 1016, 1032);
        repeat (6000) @(posedge clk);
        traffic(8'b1111_0000, 1016, 1032);
        repeat (6000) @(posedge clk);
        switch_mode('{WIDTH_X8, kd_fec_e'(r % 3)});
      end
      drain();
      ll_pct = 0;
    end else if (test_name == "link_tx_wrr_rate_fill") begin
      // a heavy class that its peer holds to about 70% of the words, at four credit delays that move
      // its credit returns across the flit phases
      do_reset();
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      free_rate[0] = 575;
      for (int d = 0; d < 4; d++) begin
        credit_delay = 20 + d;
        wrr_case(8'b0000_0111, 32'h0000_024f, 512, 512, 30000, 8'b0000_0001);
      end
      free_rate[0] = 0;
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_fill_credit") begin
      // the heavier filling class runs out of credit a line at a time beside a stalled holder
      do_reset();
      credit_delay = 20;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      fill_credit_case(8'b0111_0000, 32'h024f_0000, 4, 5, 340, 2000, 1500, 20);
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_stall_all") begin
      // the holder and every other class out of credit, credit back one class at a time
      do_reset();
      credit_delay = 20;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      bound_least = least_words(m, 1'b0, 1'b0);
      stall_all_case(8'b1111_0000, 32'h222f_0000, 4, 300, 6);
      stall_all_case('1, 32'h1111_11f1, 1, 200, 4);
      wrr_weights = 32'h1111_1111;
    end else if (test_name == "link_tx_wrr_bound") begin
      // a class that returns after running alone, and one that starts beside saturated classes
      do_reset();
      credit_delay = 20;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      bound_least = least_words(m, 1'b0, 1'b0);
      bound_case("class 0 joins class 1 that ran alone", 32'h0000_00f1, 8'b0000_0010, 8'b0000_0011, 512, 512);
      bound_case("class 1 returns beside class 0", 32'h0000_00f1, 8'b0000_0001, 8'b0000_0011, 512, 512);
      bound_case("class 0 returns beside class 1", 32'h0000_001f, 8'b0000_0010, 8'b0000_0011, 512, 512);
      bound_case("class 0 joins seven classes", 32'h1111_1111, 8'b1111_1110, 8'b1111_1111, 512, 512);
      bound_case("class 0 joins seven heavier classes", 32'h1111_11f1, 8'b1111_1110, 8'b1111_1111, 512,
                 512);
      bound_case("light class 0 joins seven heaviest", 32'hffff_fff1, 8'b1111_1110, 8'b1111_1111, 512, 512);
      bound_case("seven light classes join the heaviest", 32'h1111_111f, 8'b0000_0001, 8'b1111_1111, 512,
                 512);
      bound_case("stream classes join a heavy one", 32'h111f_0000, 8'b0001_0000, 8'b1111_0000, 1024, 1024);
      // classes stopped in the middle of a message finish it
      traffic('1, 512, 512);
      drain();
      wrr_weights = 32'h1111_1111;
      $display("RESULT service bound: %0d of 8 cases over %0d slots (the target asked for)", bound_over_target,
               TARGET_SLOTS);
    end else if (single_channel != 0) begin
      // one stream channel, 1,024-byte packets, 16 parity
      do_reset();
      traffic(8'b0001_0000, 1024, 1024);
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      repeat (2000) @(posedge clk);
      measure(20000, eff, words);
      $display(
          "RESULT packer efficiency, one stream channel, 1024-byte packets, 16 parity: %0.2f %% (target 97 %%)",
          eff * 100.0);
      if (eff < 0.97) fail($sformatf("one-channel efficiency %0.2f %% below 97 %%", eff * 100.0));
      drain();
    end else begin
      // 1. efficiency: four stream channels, 1,024-byte packets, 16 parity
      do_reset();
      traffic(8'b1111_0000, 1024, 1024);
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      repeat (2000) @(posedge clk);
      measure(20000, eff, words);
      $display(
          "RESULT packer efficiency, four stream channels, 1024-byte packets, 16 parity: %0.2f %% (target 97 %%)",
          eff * 100.0);
      if (eff < 0.97) fail($sformatf("efficiency %0.2f %% below 97 %%", eff * 100.0));
      drain();

      // 2. weighted round robin shares, all classes saturated
      wrr_weights = 32'h4211_2413;
      traffic('1, 512, 512);
      credit_delay = 20;
      repeat (1000) @(posedge clk);
      measure(30000, eff, words);
      begin
        int total_w;
        int total_words;
        total_w = 0;
        total_words = 0;
        for (int c = 0; c < NC; c++) begin
          total_w += int'(wrr_weights[4*c+:4]);
          total_words += words[c];
        end
        for (int c = 0; c < NC; c++) begin
          real share;
          real want;
          share = real'(words[c]) / real'(total_words);
          want  = real'(wrr_weights[4*c+:4]) / real'(total_w);
          $display("WRR class %0d weight %0d share %0.3f target %0.3f", c, wrr_weights[4*c+:4],
                   share, want);
          if (share < want * 0.9 || share > want * 1.1)
            fail($sformatf("WRR share of class %0d", c));
        end
      end
      drain();
      wrr_weights = 32'h1111_1111;

      // 3. messages past 1,024 bytes, every class saturated, LL traffic, 16 parity
      traffic('1, 900, 2100);
      ll_pct = 12;
      credit_delay = 40;
      repeat (8000) @(posedge clk);
      drain();
      ll_pct = 0;

      // 4. random traffic, backpressure, tight credit, LL, holds, mode switches
      traffic('1, 1, 700);
      gap_pct = 30;
      ll_pct = 20;
      credit_delay = 300;
      hold_pct = 20;
      ack_pct = 5;
      for (int r = 0; r < 6; r++) begin
        repeat (4000) @(posedge clk);
        switch_mode('{(r % 2 == 0) ? WIDTH_X16 : WIDTH_X8, kd_fec_e'((r + 1) % 3)});
      end
      repeat (3000) @(posedge clk);

      // 5. reset in the middle of traffic, then short messages at x8
      do_reset();
      traffic('1, 1, 40);
      gap_pct = 10;
      m = '{WIDTH_X8, FEC_P8};
      link_up(m);
      repeat (6000) @(posedge clk);
      drain();

      // 6. short messages of one class: the continued segment, the end of the message and the next
      // message compete for the two fragments of the class in a beat
      do_reset();
      traffic(8'b0001_0000, 4, 120);
      gap_pct = 0;
      m = '{WIDTH_X16, FEC_P16};
      link_up(m);
      cont_pair_beats = 0;
      repeat (5000) @(posedge clk);
      drain();
      $display("beats with a continued segment and a second fragment of its class: %0d", cont_pair_beats);
      if (cont_pair_beats == 0) fail("the two-fragment rule never applied to a continued segment");

      // 7. ties in the credit report
      begin
        int upper_first;
        int trials;
        upper_first = 0;
        trials = 0;
        traffic('0, 64, 64);
        credit_manual = 1'b1;
        for (int t = 0; t < 32; t++) begin
          int n;
          // wait until every class is reported as freed
          n = 0;
          while (n < 200 && reported != freed_count) begin
            @(posedge clk);
            n++;
          end
          if (reported != freed_count) fail("freed lines stay unreported while no line is freed");
          repeat (8) @(posedge clk);
          tie_class = 2 * (t % 4);
          tie_first = -1;
          tie_armed <= 1'b1;
          n = 0;
          while (n < 200 && tie_first < 0) begin
            @(posedge clk);
            n++;
          end
          if (tie_first < 0) fail("tied classes not reported");
          else begin
            trials++;
            if (tie_first != tie_class) upper_first++;
          end
        end
        $display("credit report ties: the upper class went first in %0d of %0d trials", upper_first,
                 trials);
        // a round-robin refresh may name the upper class first, but not in most trials
        if (upper_first * 4 > trials) fail("a credit report tie went to the upper class");
        credit_manual = 1'b0;
      end

      // 8. abort and restart keeps the queues consistent
      gap_pct = 10;
      traffic('1, 1, 300);
      repeat (3000) @(posedge clk);
      abort <= 1'b1;
      tx_en <= 1'b0;
      @(posedge clk);
      abort <= 1'b0;
      repeat (50) @(posedge clk);
      $display("note: flits cut by the abort are not checked; their payload is the replay's job");
    end

    void'(wait_report("whole test"));
    $display("flits %0d payload %0d idle %0d control %0d with LL %0d, LL sent %0d seen %0d", flits,
             payload_flits, idle_flits, control_flits, ll_flits, ll_sent, ll_seen);
    $display("LL message numbers checked: %0d", ll_numbers_checked);
    if (ll_seen != 0 && ll_numbers_checked == 0) fail("no LL message number checked");
    $display(
        "LL take to beat 0: %0d cycles; longest LL wait for a take: %0d cycles; longest gap between reports of a class: %0d headers",
        ll_take_to_beat_max, ll_wait_max, max_hdr_gap);
    if (single_channel == 0 && test_name != "link_tx_wrr" && test_name != "link_tx_wrr_ratio" &&
        test_name != "link_tx_wrr_bound" && test_name != "link_tx_wrr_stall" &&
        test_name != "link_tx_wrr_stall_fill" && test_name.substr(0, 10) != "link_tx_wrr") begin
      if (control_flits == 0 || idle_flits == 0 || payload_flits == 0 || ll_flits == 0)
        fail("a flit type was never sent");
      if (ll_wait_max > 4 + 4) fail("an LL message waited more than one slot");
      if (max_hdr_gap > 64) fail("a credit class went unreported for more than 64 headers");
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED watchdog");
  end

endmodule
