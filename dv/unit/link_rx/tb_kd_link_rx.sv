// Receive link layer testbench: packer and decoder models drive kd_link_rx, a reference model checks it.
module tb_kd_link_rx;
  import kd_pkg::*;
  import kd_link_rx_tb_pkg::*;

  localparam longint WATCHDOG = 400_000;

  // DUT PORTS
  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_rx_en;
  logic i_init;
  logic i_abort;
  logic i_link_down;
  logic i_raw_valid;
  kd_beat_t i_raw_beat;
  logic [BEAT_IDX_W-1:0] i_raw_idx;
  kd_fec_e i_raw_fec;
  logic i_dec_status_valid;
  kd_dec_status_t i_dec_status;
  logic i_dec_beat_valid;
  kd_beat_t i_dec_beat;
  logic [BEAT_IDX_W-1:0] i_dec_beat_idx;
  logic [RX_SLOT_W-1:0] i_dec_beat_slot;
  logic i_dec_beat_last;
  logic o_peer_ack_valid;
  logic [ACK_W-1:0] o_peer_ack;
  logic o_peer_nak;
  logic o_peer_credit_valid;
  logic [2:0] o_peer_credit_class;
  logic [CREDIT_W-1:0] o_peer_credit_count;
  kd_seq_t o_local_ack;
  logic o_local_ack_valid;
  logic o_nak_pending;
  logic i_nak_sent;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] o_freed_count;
  logic o_vd_valid;
  logic [LL_IDX_W-1:0] o_vd_index;
  logic [LL_TAG_W-1:0] o_vd_tag;
  kd_llv_reason_e o_vd_reason;
  logic o_fc_valid;
  logic i_fc_ready;
  logic o_fc_hidden;
  logic [LL_IDX_W-1:0] o_fc_index;
  logic [LL_TAG_W-1:0] o_fc_tag;
  logic [LL_LEN_W-1:0] o_fc_len;
  logic [LL_W-1:0] o_fc_data;
  logic o_rx_sw_valid;
  kd_mode_t o_rx_sw_mode;
  logic [7:0] o_rx_sw_flit_num;
  logic [NUM_CLASSES-1:0] o_cls_valid;
  logic [NUM_CLASSES-1:0] i_cls_ready;
  kd_line_t [NUM_CLASSES-1:0] o_cls_line;
  logic o_evt_crc_fail;
  logic o_evt_uncorr;
  logic [4:0] o_evt_corr_symbols;
  logic o_evt_ll_poison;
  logic o_idle;
  logic o_drained;
  bit raw_read_x8 = 0;  // the lane layer reads every flit at x8

  kd_link_rx dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rx_en            (i_rx_en),
      .i_init             (i_init),
      .i_abort            (i_abort),
      .i_link_down        (i_link_down),
      .i_raw_valid        (i_raw_valid),
      .i_raw_beat         (i_raw_beat),
      .i_raw_idx          (i_raw_idx),
      .i_raw_fec          (i_raw_fec),
      .i_raw_width        (raw_read_x8 ? WIDTH_X8 : WIDTH_X16),
      .i_ll_meta2         ('0),
      .i_dec_status_valid (i_dec_status_valid),
      .i_dec_status       (i_dec_status),
      .i_dec_beat_valid   (i_dec_beat_valid),
      .i_dec_beat         (i_dec_beat),
      .i_dec_beat_idx     (i_dec_beat_idx),
      .i_dec_beat_slot    (i_dec_beat_slot),
      .i_dec_beat_last    (i_dec_beat_last),
      .o_peer_ack_valid   (o_peer_ack_valid),
      .o_peer_ack         (o_peer_ack),
      .o_peer_nak         (o_peer_nak),
      .o_peer_credit_valid(o_peer_credit_valid),
      .o_peer_credit_class(o_peer_credit_class),
      .o_peer_credit_count(o_peer_credit_count),
      .o_local_ack        (o_local_ack),
      .o_local_ack_valid  (o_local_ack_valid),
      .o_nak_pending      (o_nak_pending),
      .i_nak_sent         (i_nak_sent),
      .o_freed_count      (o_freed_count),
      .o_vd_valid         (o_vd_valid),
      .o_vd_index         (o_vd_index),
      .o_vd_tag           (o_vd_tag),
      .o_vd_reason        (o_vd_reason),
      .o_fc_valid         (o_fc_valid),
      .i_fc_ready         (i_fc_ready),
      .o_fc_hidden        (o_fc_hidden),
      .o_fc_index         (o_fc_index),
      .o_fc_tag           (o_fc_tag),
      .o_fc_len           (o_fc_len),
      .o_fc_data          (o_fc_data),
      .o_rx_sw_valid      (o_rx_sw_valid),
      .o_rx_sw_mode       (o_rx_sw_mode),
      .o_rx_sw_flit_num   (o_rx_sw_flit_num),
      .o_cls_valid        (o_cls_valid),
      .i_cls_ready        (i_cls_ready),
      .o_cls_line         (o_cls_line),
      .o_evt_crc_fail     (o_evt_crc_fail),
      .o_evt_uncorr       (o_evt_uncorr),
      .o_evt_corr_symbols (o_evt_corr_symbols),
      .o_evt_ll_poison    (o_evt_ll_poison),
      .o_idle             (o_idle),
      .o_drained          (o_drained)
  );

  always #1 i_clk = ~i_clk;

  // TESTBENCH STATE
  longint cycle = 0;
  int errors = 0;
  string test_name;
  int seed = 1;
  int reset_cycles = 5;  // length of the reset in mid-traffic of link_rx_random
  bit tb_reset;

  flit_c tx_q[$];
  flit_c dec_q[$];
  flit_c stat_pend[$];
  model_c model = new();
  packer_c packer = new();
  longint consumed[NUM_CLASSES];
  int slot_ctr;
  int flit_num_ctr;
  int flits_total;
  int emit_ctr;
  int dec_slots = 12;  // flits in the decoder model at most
  int ready_pct = 80;
  int fc_ready_pct = 70;
  int gap_pct = 20;
  int naks_sent;
  int crc_fail_seen;
  int uncorr_seen;
  int corr_symbols_seen;
  int poison_seen;
  longint lines_seen;
  int verdicts_seen;
  int finals_seen;
  int max_vd_latency_few;
  int max_vd_latency_any;
  longint vd_status_at[16];
  bit vd_few_errors[16];
  bit vd_owed[16];  // status issued, verdict not yet out

  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // LINE TRACE
  // With +TRACE=<file> every cycle writes the line ports, the freed counts and the RAM writes of the
  // class buffers, so that two versions of the RTL can be compared cycle by cycle.
  logic [NUM_CLASSES-1:0] trace_wr_en;
  logic [NUM_CLASSES-1:0][7:0] trace_wr_addr;
  int trace_fd = 0;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_trace
    assign trace_wr_en[c]   = dut.g_class[c].u_msgbuf.ram_wr_en;
    assign trace_wr_addr[c] = 8'(dut.g_class[c].u_msgbuf.ram_wr_addr_r);
  end

  // Bytes of a line beyond its byte count carry no data, so they are left out
  function automatic kd_line_t trace_line(kd_line_t line);
    kd_line_t r;
    r = line;
    for (int b = 0; b < LINE_W / 8; b++) if (b > int'(line.bytes)) r.data[8*b+:8] = '0;
    return r;
  endfunction

  initial begin
    string trace_file;
    if ($value$plusargs("TRACE=%s", trace_file)) trace_fd = $fopen(trace_file, "w");
  end

  always @(posedge i_clk) begin
    if (trace_fd != 0) begin
      $fwrite(trace_fd, "%0d %b", cycle, i_rst_n);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        $fwrite(trace_fd, " %b%b %h %b %h", o_cls_valid[c], i_cls_ready[c], o_freed_count[c],
                trace_wr_en[c], trace_wr_addr[c]);
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_cls_valid[c] && i_cls_ready[c]) $fwrite(trace_fd, " line%0d %h", c, trace_line(o_cls_line[c]));
      end
      $fwrite(trace_fd, "\n");
    end
  end

  // RAW BEAT DRIVER
  // Values driven at an edge are seen by the DUT at the next edge, cycle + 1.
  flit_c raw_cur;
  flit_c raw_driven;  // flit of the beat the DUT takes at this edge
  int raw_beat;
  int raw_gap;
  bit raw_skip;
  int down_left;  // link-down cycles still to drive
  bit down_on_cut;  // the next cut flit takes the link down
  int aborts_cut;
  int aborts_with_beat;
  int aborts_whole;
  int split_flits;  // early flits with a raw beat after the link came up
  int fall_meets_beat0;  // a raw beat 0 taken in the first cycle after a link-down
  bit raw_down_before;
  longint spec_due[$];  // cycles of the speculative LL copies still to come

  always @(posedge i_clk) begin
    // A flit is early when the DUT takes its raw beat 0 with i_link_down high
    if (i_raw_valid && raw_driven != null) begin
      if (i_raw_idx == '0 && i_link_down) raw_driven.early = 1;
      if (i_raw_idx == '0 && !i_link_down && raw_down_before) fall_meets_beat0++;
      if (i_raw_idx != '0 && !i_link_down && raw_driven.early && !raw_driven.split) begin
        raw_driven.split = 1;
        split_flits++;
      end
    end
    raw_driven = null;
    raw_down_before = i_link_down;

    i_raw_valid <= 1'b0;
    i_abort <= 1'b0;
    if (tb_reset) begin
      raw_cur  = null;
      raw_gap  = 0;
      raw_skip = 0;
    end else if (raw_skip) begin
      raw_skip = 0;
    end else begin
      if (raw_cur == null) begin
        if (raw_gap > 0) raw_gap--;
        else if (tx_q.size() > 0 && dec_q.size() < dec_slots) begin
          raw_cur  = tx_q.pop_front();
          raw_beat = 0;
          raw_cur.build();
          raw_cur.tap();
          raw_cur.flit_num = flit_num_ctr;
          flits_total++;
          flit_num_ctr = (flit_num_ctr + 1) % 256;
          if (raw_cur.emitted) begin
            spec_due.push_back(cycle + 6);
            raw_cur.emit_index = emit_ctr;
            emit_ctr = (emit_ctr + 1) % 16;
          end
        end
      end
      if (raw_cur != null) begin
        // A cut flit loses its third beat, which comes with the abort or not at all. An abort
        // that comes with a last beat leaves the flit whole.
        if (raw_cur.cut && raw_beat == 2) begin
          i_abort <= 1'b1;
          if ($urandom_range(0, 1) == 0) begin
            i_raw_valid <= 1'b1;
            i_raw_beat  <= raw_cur.raw_beat(raw_beat);
            i_raw_idx   <= BEAT_IDX_W'(raw_beat);
            i_raw_fec   <= kd_fec_e'(raw_cur.fec);
            raw_driven = raw_cur;
            aborts_with_beat++;
          end
          raw_cur = null;
          aborts_cut++;
          if (down_on_cut) begin
            down_left = 2;
            down_on_cut = 0;
            raw_gap = 3;
          end
        end else begin
          if (raw_beat == FLIT_BEATS - 1 && $urandom_range(0, 99) == 0) begin
            i_abort <= 1'b1;
            aborts_whole++;
          end
          i_raw_valid <= 1'b1;
          i_raw_beat  <= raw_cur.raw_beat(raw_beat);
          i_raw_idx   <= BEAT_IDX_W'(raw_beat);
          i_raw_fec   <= kd_fec_e'(raw_cur.fec);
          raw_driven = raw_cur;
          raw_skip   = raw_cur.x8;
          raw_beat++;
          if (raw_beat == FLIT_BEATS) begin
            raw_cur.slot = slot_ctr;
            slot_ctr = (slot_ctr + 1) % 16;
            raw_cur.status_cycle = int'(cycle) + 1 + raw_cur.status_delay;
            stat_pend.push_back(raw_cur);
            dec_q.push_back(raw_cur);
            model.flit(raw_cur);
            raw_cur = null;
            raw_gap = ($urandom_range(0, 99) < gap_pct) ? $urandom_range(1, 3) : 0;
          end
        end
      end
    end
  end

  // DECODER OUTPUT MODEL
  // Statuses leave when due, one per cycle, out of flit order, with the status rule of the decoder: a
  // fast status goes first, and in the two cycles after a two-pass status at most one status leaves
  // and never another two-pass one. A slower status leaves the first of those cycles to a fast status
  // due in the second. Corrected beats leave in flit order with the decoder's timing: the beats of a
  // flit back to back, the first one 2 cycles after the status at the earliest, or 4 when the CRC term
  // takes two passes. An idle flit without an LL message leaves as its beat 0 alone.
  localparam int FIRST_BEAT_WAIT = 2;
  localparam int TWO_PASS_WAIT = 2;

  flit_c beat_cur;
  int out_beat;
  bit out_skip;
  bit out_short;
  int short_flits;
  longint two_pass_at;  // cycle of the last two-pass status
  bit two_pass_next_used;  // a status left in the cycle after it
  int two_pass_statuses;
  int two_pass_held;  // cycles in which the rule held back a due status

  function automatic bit status_before(flit_c a, flit_c b);
    if (a.fast() != b.fast()) return a.fast();
    return a.status_cycle < b.status_cycle;
  endfunction

  always @(posedge i_clk) begin
    i_dec_status_valid <= 1'b0;
    i_dec_beat_valid   <= 1'b0;
    if (tb_reset) begin
      beat_cur = null;
      out_skip = 0;
      two_pass_at = -8;
      two_pass_next_used = 0;
    end else begin
      int pick;
      longint now;
      bit first_after;
      bit second_after;
      bit due;
      now = cycle + 1;
      first_after = (now == two_pass_at + 1);
      second_after = (now == two_pass_at + 2);
      pick = -1;
      due = 0;
      foreach (stat_pend[k]) begin
        if (stat_pend[k].status_cycle <= now) begin
          due = 1;
          if (!((first_after || second_after) && stat_pend[k].two_pass()) &&
              !(second_after && two_pass_next_used) &&
              (pick < 0 || status_before(stat_pend[k], stat_pend[pick])))
            pick = k;
        end
      end
      if (pick >= 0 && first_after && !stat_pend[pick].fast()) begin
        foreach (stat_pend[k]) if (stat_pend[k].fast() && stat_pend[k].status_cycle == now + 1) pick = -1;
      end
      if (due && pick < 0) two_pass_held++;
      if (pick >= 0) begin
        if (stat_pend[pick].two_pass()) begin
          two_pass_at = now;
          two_pass_next_used = 0;
          two_pass_statuses++;
        end else if (first_after) begin
          two_pass_next_used = 1;
        end
        i_dec_status_valid <= 1'b1;
        i_dec_status <= stat_pend[pick].status();
        if (stat_pend[pick].emitted) begin
          int per_cw[2];
          per_cw = '{0, 0};
          foreach (stat_pend[pick].fix_pos[e]) per_cw[stat_pend[pick].fix_pos[e]%2]++;
          vd_status_at[stat_pend[pick].emit_index%16] = cycle + 1;
          vd_owed[stat_pend[pick].emit_index%16] = 1;
          vd_few_errors[stat_pend[pick].emit_index%16] = (per_cw[0] <= 2 && per_cw[1] <= 2);
        end
        stat_pend[pick].beat_wait = FIRST_BEAT_WAIT + stat_pend[pick].beat_delay;
        if (stat_pend[pick].two_pass()) stat_pend[pick].beat_wait += TWO_PASS_WAIT;
        stat_pend[pick].status_cycle = -int'(cycle + 1);  // negative: issued at that cycle
        stat_pend.delete(pick);
      end
      if (out_skip) out_skip = 0;
      else begin
        if (beat_cur == null && dec_q.size() > 0 && dec_q[0].status_cycle < 0 &&
            (cycle + 1) >= (-dec_q[0].status_cycle + dec_q[0].beat_wait)) begin
          beat_cur  = dec_q[0];
          out_beat  = 0;
          out_short = beat_cur.leaves_short();
        end
        if (beat_cur != null) begin
          bit beat_ends;
          beat_ends = out_short || (out_beat == FLIT_BEATS - 1);
          i_dec_beat_valid <= 1'b1;
          i_dec_beat <= beat_cur.dec_beat(out_beat);
          i_dec_beat_idx <= BEAT_IDX_W'(out_beat);
          i_dec_beat_slot <= RX_SLOT_W'(beat_cur.slot);
          i_dec_beat_last <= beat_ends;
          out_beat++;
          if (beat_ends) begin
            if (out_short) short_flits++;
            void'(dec_q.pop_front());
            beat_cur = null;
            // Gaps come between flits only
            out_skip = ($urandom_range(0, 99) < 5);
          end
        end
      end
    end
  end

  // CRC TERM BOUND
  // With the status rule a single-pass term comes 2 cycles after its status and a two-pass term 3 or
  // 4, never later than the first beat of its flit.
  // The term takes two passes when a codeword has a correction inside the CRC span in entries 4 to 7
  function automatic bit status_two_pass(kd_dec_status_t status);
    for (int e = 0; e < MAX_ERRS; e++)
    if ((e % (MAX_ERRS / 2)) >= 4 && status.errs[e].valid &&
        int'(status.errs[e].pos) < crc_span(int'(status.fec)))
      return 1;
    return 0;
  endfunction

  longint term_status_at[16];
  bit term_two_pass[16];
  int term_wait[16];  // 0 until the term has come
  int term_wait_max;
  int two_pass_tight;  // latest two-pass term with the first beat of its flit at its earliest

  always @(posedge i_clk) begin
    if (!i_rst_n || tb_reset) begin
      foreach (term_status_at[k]) term_status_at[k] = -1;
    end else begin
      if (dut.fix_valid) begin
        int wait_cycles;
        wait_cycles = int'(cycle - term_status_at[dut.fix_slot]);
        if (term_status_at[dut.fix_slot] < 0 || term_wait[dut.fix_slot] != 0)
          fail("CRC term without a status");
        else if (term_two_pass[dut.fix_slot] ? (wait_cycles < 3 || wait_cycles > 4) : (wait_cycles != 2))
          fail($sformatf("CRC term %0d cycles after its status, two passes %0d", wait_cycles,
                         term_two_pass[dut.fix_slot]));
        if (wait_cycles > term_wait_max) term_wait_max = wait_cycles;
        term_wait[dut.fix_slot] = wait_cycles;
      end
      if (i_dec_beat_valid && i_dec_beat_idx == '0 && term_wait[i_dec_beat_slot] == 4 &&
          cycle - term_status_at[i_dec_beat_slot] == FIRST_BEAT_WAIT + TWO_PASS_WAIT)
        two_pass_tight++;
      if (i_dec_status_valid) begin
        term_status_at[i_dec_status.slot] = cycle;
        term_two_pass[i_dec_status.slot] = status_two_pass(i_dec_status);
        term_wait[i_dec_status.slot] = 0;
      end
    end
  end

  // READY, NAK RESPONSE AND MONITORS
  bit nak_hold;
  int fc_draw;
  longint ll_free_at;

  always @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) i_cls_ready[c] <= ($urandom_range(0, 99) < ready_pct);
    // LL port output: two cycles per copy, speculative copies first
    if (o_fc_valid && i_fc_ready) ll_free_at = cycle + 2;
    while (spec_due.size() > 0 && spec_due[0] <= cycle) begin
      void'(spec_due.pop_front());
      ll_free_at = ((ll_free_at > cycle) ? ll_free_at : cycle) + 2;
    end
    // Drawn every cycle, so the random stream does not depend on the final copies the DUT offers
    fc_draw = $urandom_range(0, 99);
    i_fc_ready <= (ll_free_at <= cycle + 1) && !(spec_due.size() > 0 && spec_due[0] <= cycle + 2) &&
        (fc_draw < fc_ready_pct);
    i_nak_sent <= 1'b0;
    if (tb_reset) begin
      nak_hold = 0;
    end else begin
      if (nak_hold) nak_hold = 0;
      else if (o_nak_pending && $urandom_range(0, 1) == 0) begin
        i_nak_sent <= 1'b1;
        naks_sent++;
        nak_hold = 1;
      end

      // Class lines
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_cls_valid[c] && i_cls_ready[c]) begin
          consumed[c]++;
          lines_seen++;
          if (model.lines[c].size() == 0) fail($sformatf("class %0d: unexpected line", c));
          else begin
            kd_line_t e;
            kd_line_t g;
            bit same;
            e = model.lines[c].pop_front();
            g = o_cls_line[c];
            same = (e.som == g.som) && (e.eom == g.eom) && (e.bytes == g.bytes);
            for (int b = 0; b <= int'(e.bytes); b++)
            if (e.data[8*b+:8] !== g.data[8*b+:8]) same = 0;
            if (!same)
              fail($sformatf(
                   "class %0d line: got som %0d eom %0d bytes %0d data %h, expected som %0d eom %0d bytes %0d data %h",
                   c,
                   g.som,
                   g.eom,
                   g.bytes,
                   g.data[127:0],
                   e.som,
                   e.eom,
                   e.bytes,
                   e.data[127:0]
                   ));
          end
        end
      end

      // Header fields
      if (o_peer_ack_valid != o_peer_credit_valid) fail("ack and credit valid differ");
      if (o_peer_ack_valid) begin
        if (model.peers.size() == 0) fail("unexpected peer header");
        else begin
          exp_peer_t p;
          p = model.peers.pop_front();
          if (int'(o_peer_ack) != p.ack || o_peer_nak != p.nak || int'(o_peer_credit_class) != p.credit_class ||
              int'(o_peer_credit_count) != p.credit_count)
            fail($sformatf(
                 "peer header: ack %0d nak %0d class %0d count %0d, expected %0d %0d %0d %0d",
                 o_peer_ack,
                 o_peer_nak,
                 o_peer_credit_class,
                 o_peer_credit_count,
                 p.ack,
                 p.nak,
                 p.credit_class,
                 p.credit_count
                 ));
        end
      end

      // Mode switch
      if (o_rx_sw_valid) begin
        if (model.sws.size() == 0) fail("unexpected mode switch");
        else begin
          exp_sw_t s;
          s = model.sws.pop_front();
          if (o_rx_sw_mode != s.mode || int'(o_rx_sw_flit_num) != s.flit_num)
            fail($sformatf(
                 "mode switch: mode %0h flit %0d, expected %0h %0d",
                 o_rx_sw_mode,
                 o_rx_sw_flit_num,
                 s.mode,
                 s.flit_num
                 ));
        end
      end

      // The join settles the LL outcome of its flit, in the order the DUT joins flits
      if (dut.fix_valid) model.joined(int'(dut.fix_slot));
      while (model.errors.size() > 0) fail(model.errors.pop_front());

      // LL verdicts, in any order
      if (o_vd_valid) begin
        int found;
        longint latency;
        found = -1;
        verdicts_seen++;
        latency = cycle - vd_status_at[o_vd_index];
        if (vd_few_errors[o_vd_index]) begin
          if (latency > max_vd_latency_few) max_vd_latency_few = int'(latency);
          if (latency > 2)
            fail($sformatf(
                 "verdict %0d cycles after its status, at most two errors per codeword", latency));
        end else begin
          if (latency > max_vd_latency_any) max_vd_latency_any = int'(latency);
          if (latency > 4) fail($sformatf("verdict %0d cycles after its status", latency));
        end
        foreach (model.vds[k]) if (found < 0 && model.vds[k].index == int'(o_vd_index)) found = k;
        if (found < 0) fail($sformatf("verdict for index %0d not expected", o_vd_index));
        else begin
          if (!model.vds[found].settled) fail($sformatf("verdict for index %0d before its join", o_vd_index));
          if (model.vds[found].tag != int'(o_vd_tag) || model.vds[found].reason != o_vd_reason)
            fail($sformatf(
                 "verdict index %0d: tag %0d reason %0d, expected tag %0d reason %0d",
                 o_vd_index,
                 o_vd_tag,
                 o_vd_reason,
                 model.vds[found].tag,
                 model.vds[found].reason
                 ));
          model.vds.delete(found);
        end
      end

      // Final copies, in flit order, each after its own verdict
      if (o_fc_valid && i_fc_ready) begin
        finals_seen++;
        if (model.fcs.size() == 0) fail("unexpected final copy");
        else begin
          exp_fc_t f;
          f = model.fcs.pop_front();
          if (o_fc_hidden != f.hidden || int'(o_fc_tag) != f.tag || int'(o_fc_len) != f.len ||
              o_fc_data !== f.data || (!f.hidden && int'(o_fc_index) != f.index))
            fail($sformatf(
                 "final copy: hidden %0d index %0d tag %0d len %0d, expected %0d %0d %0d %0d",
                 o_fc_hidden,
                 o_fc_index,
                 o_fc_tag,
                 o_fc_len,
                 f.hidden,
                 f.index,
                 f.tag,
                 f.len
                 ));
          if (!f.hidden)
            foreach (model.vds[k])
            if (model.vds[k].index == f.index) fail("final copy before its verdict");
        end
      end

      // Events
      if (o_evt_crc_fail) crc_fail_seen++;
      if (o_evt_uncorr) uncorr_seen++;
      corr_symbols_seen += int'(o_evt_corr_symbols);
      if (o_evt_ll_poison) poison_seen++;
    end
  end

  // SHARED NAKS
  // A header carries one NAK bit, so an error episode that opens while the NAK of an earlier one still
  // waits for its header shares that NAK. Flits are decided in flit order, each where the DUT takes it.
  bit nak_owed;
  int naks_shared;

  always @(posedge i_clk) begin
    if (!i_rst_n || tb_reset || i_init) begin
      nak_owed = 0;
    end else if (dut.u_order.take) begin
      if (model.opens.size() == 0) begin
        fail("a flit decided that the model does not hold");
      end else if (model.opens.pop_front()) begin
        if (nak_owed && !i_nak_sent) naks_shared++;
        nak_owed = 1;
      end else if (i_nak_sent) begin
        nak_owed = 0;
      end
    end else if (i_nak_sent) begin
      nak_owed = 0;
    end
  end

  // IDLE
  // Low from a raw beat 0 that is taken until the flit has its verdict: while a raw flit is open,
  // while a complete flit waits for its status, and while an issued status waits for its verdict.
  int idle_high_cycles;
  bit raw_open_seen;

  always @(posedge i_clk) begin
    if (!i_rst_n || tb_reset) begin
      raw_open_seen = 0;
      foreach (vd_owed[k]) vd_owed[k] = 0;
    end else begin
      bit owed;
      owed = raw_open_seen || stat_pend.size() > 0;
      for (int k = 0; k < 16; k++) if (vd_owed[k] && vd_status_at[k] < cycle) owed = 1;
      if (o_idle && owed) fail("idle while a flit is owed its verdict");
      if (o_idle && (o_vd_valid || o_fc_valid)) fail("idle with a verdict or final copy out");
      if (o_idle) idle_high_cycles++;
      if (o_vd_valid) vd_owed[o_vd_index] = 0;
      if (i_raw_valid && (i_raw_idx == BEAT_IDX_W'(FLIT_BEATS - 1))) raw_open_seen = 0;
      else if (i_abort) raw_open_seen = 0;
      else if (i_raw_valid && i_raw_idx == '0) raw_open_seen = 1;
    end
  end

  // Cases the directed flits must reach
  int three_header_beats;
  int three_line_beats;
  int inits_done;
  int resets_done;

  // The slot release of a short flit in the cycle in which the next flit's beat 0 reaches the decision
  // stage, and that flit's decision taken in the same cycle
  int release_meets_beat0;
  int release_meets_take;

  always @(posedge i_clk) begin
    if (i_rst_n && dut.u_unpack.i_beat_valid && (&dut.u_unpack.walk_hdr)) three_header_beats++;
    if (i_rst_n && dut.g_class[2].u_msgbuf.push_count == 2'd3) three_line_beats++;
    if (i_rst_n && dut.u_unpack.short_valid_r[FLIT_BEATS-2] && dut.u_unpack.c_valid_r &&
        dut.u_unpack.c_idx_r == '0) begin
      release_meets_beat0++;
      if (dut.u_order.take && dut.u_order.head_r == dut.u_unpack.c_slot_r) release_meets_take++;
    end
  end

  // Outputs that must be quiet in reset and in the first cycle after it
  logic rst_d1 = 1'b1;
  logic rst_d2 = 1'b1;
  always @(posedge i_clk) begin
    rst_d1 <= i_rst_n;
    rst_d2 <= rst_d1;
    if (!rst_d1 || !rst_d2) begin
      if (o_vd_valid || o_fc_valid || (|o_cls_valid) || o_peer_ack_valid || o_peer_credit_valid ||
          o_rx_sw_valid || o_nak_pending || o_local_ack_valid)
        fail("valid output during or right after reset");
    end
  end

  // FLIT CONSTRUCTION
  function automatic flit_c clone(flit_c f);
    flit_c n = new();
    n.fec = f.fec;
    n.ftype = f.ftype;
    n.ll = f.ll;
    n.seq = f.seq;
    n.x8 = f.x8;
    n.ll_tag = f.ll_tag;
    n.ll_len = f.ll_len;
    n.ll_num = f.ll_num;
    n.msg_id = f.msg_id;
    n.ll_data = f.ll_data;
    foreach (f.segs[i]) n.segs.push_back(f.segs[i]);
    return n;
  endfunction

  function automatic flit_c idle_flit(int fec, bit with_ll);
    flit_c f = new();
    f.fec = fec;
    if (with_ll) f.set_ll($urandom_range(0, 255), $urandom_range(1, 56));
    f.pad_to_end();
    return f;
  endfunction

  function automatic flit_c control_flit(int fec, kd_mode_t mode, int index, int slots);
    flit_c f = new();
    f.fec   = fec;
    f.ftype = FT_CONTROL;
    f.segs.push_back(ctrl_seg(mode, index, slots));
    f.pad_to_end();
    return f;
  endfunction

  // Payload flit from the packer, or an idle flit when nothing fits
  function automatic flit_c packed_flit(int fec, bit with_ll, int seq);
    flit_c f = new();
    f.fec = fec;
    if (with_ll) f.set_ll($urandom_range(0, 255), $urandom_range(1, 56));
    if (packer.pack(f, consumed) > 0) begin
      f.ftype = FT_PAYLOAD;
      f.seq   = seq;
    end
    return f;
  endfunction

  // Replay of a stored flit with a fresh header, padded to a larger bulk end
  function automatic flit_c replay_of(flit_c s, int fec, bit fresh_ll);
    flit_c f = new();
    f.fec   = (bulk_end(fec) >= bulk_end(s.fec)) ? fec : s.fec;
    f.ftype = s.ftype;
    f.seq   = s.seq;
    if (s.ll) begin
      if (fresh_ll) f.set_ll($urandom_range(0, 255), $urandom_range(1, 56));
      else f.segs.push_back(null_seg(14));
    end
    foreach (s.segs[i]) f.segs.push_back(s.segs[i]);
    if (bulk_end(f.fec) > bulk_end(s.fec))
      f.segs.push_back(null_seg(bulk_end(f.fec) - bulk_end(s.fec) - 1));
    return f;
  endfunction

  task automatic send(flit_c f);
    while (tx_q.size() >= 2) @(posedge i_clk);
    tx_q.push_back(f);
  endtask

  // Wait until everything sent has been checked
  task automatic drain(int limit);
    int waited = 0;
    bit busy = 1;
    while (busy) begin
      @(posedge i_clk);
      busy = tx_q.size() > 0 || dec_q.size() > 0 || stat_pend.size() > 0 || raw_cur != null ||
          model.vds.size() > 0 || model.fcs.size() > 0 || model.peers.size() > 0 || model.sws.size() > 0;
      for (int c = 0; c < NUM_CLASSES; c++) if (model.lines[c].size() > 0) busy = 1;
      if (++waited > limit) begin
        fail($sformatf(
             "drain timed out: tx %0d dec %0d vd %0d fc %0d peers %0d",
             tx_q.size(),
             dec_q.size(),
             model.vds.size(),
             model.fcs.size(),
             model.peers.size()
             ));
        for (int c = 0; c < NUM_CLASSES; c++)
        if (model.lines[c].size() > 0)
          $display("  class %0d: %0d lines owed", c, model.lines[c].size());
        busy = 0;
      end
    end
    repeat (20) @(posedge i_clk);
  endtask

  task automatic reset_tb();
    tx_q.delete();
    dec_q.delete();
    stat_pend.delete();
    model.reset();
    packer = new();
    foreach (consumed[c]) consumed[c] = 0;
    slot_ctr = 0;
    flit_num_ctr = 0;
  endtask

  task automatic do_reset(int cycles);
    i_rst_n <= 1'b0;
    tb_reset = 1;
    repeat (cycles) @(posedge i_clk);
    reset_tb();
    tb_reset = 0;
    i_rst_n <= 1'b1;
  endtask

  task automatic check_end();
    kd_seq_t want_ack = kd_seq_t'(model.expected_seq - 1);
    if (naks_sent != model.naks - naks_shared)
      fail($sformatf(
           "NAKs sent %0d, expected %0d for %0d episodes",
           naks_sent,
           model.naks - naks_shared,
           model.naks
           ));
    if (o_local_ack_valid != model.ack_valid || (model.ack_valid && o_local_ack != want_ack))
      fail($sformatf(
           "local ack %0d valid %0d, expected %0d valid %0d",
           o_local_ack,
           o_local_ack_valid,
           want_ack,
           model.ack_valid
           ));
    for (int c = 0; c < NUM_CLASSES; c++)
      if (int'(o_freed_count[c]) != int'(consumed[c] % 256))
        fail($sformatf("class %0d freed %0d, expected %0d", c, o_freed_count[c], consumed[c] % 256
             ));
    if (crc_fail_seen != model.crc_fails)
      fail($sformatf("CRC fail events %0d, expected %0d", crc_fail_seen, model.crc_fails));
    if (uncorr_seen != model.uncorrs)
      fail($sformatf("uncorrectable events %0d, expected %0d", uncorr_seen, model.uncorrs));
    if (corr_symbols_seen != model.corr_symbols)
      fail($sformatf("corrected symbols %0d, expected %0d", corr_symbols_seen, model.corr_symbols));
    if (poison_seen != model.poisons)
      fail($sformatf("poison events %0d, expected %0d", poison_seen, model.poisons));
  endtask

  // SCENARIOS
  `include "tb_kd_link_rx_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "link_rx_unpack";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    i_rx_en = 1'b1;
    i_init = 1'b0;
    i_raw_valid = 1'b0;
    i_abort = 1'b0;
    i_dec_status_valid = 1'b0;
    i_dec_beat_valid = 1'b0;
    i_nak_sent = 1'b0;
    i_fc_ready = 1'b0;
    i_cls_ready = '0;
    tb_reset = 1;
    repeat (4) @(posedge i_clk);
    reset_tb();
    tb_reset = 0;
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    case (test_name)
      "link_rx_unpack": run_unpack();
      "link_rx_ll": run_ll();
      "link_rx_random": run_random();
      "link_rx_repeat": run_repeat();
      "link_rx_quick_up": run_quick_up();
      "link_rx_ll_number": run_ll_number();
      "link_rx_ll_reorder": run_ll_reorder();
      "link_rx_stale_up": run_stale_up();
      "link_rx_early_up": run_early_up();
      "link_rx_win_lookalike": run_win_lookalike();
      "link_rx_status_burst": run_status_burst();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    check_end();
    if (test_name == "link_rx_unpack" && (three_header_beats == 0 || three_line_beats == 0))
      fail($sformatf(
           "directed cases missed: beats with three headers %0d, with three lines %0d",
           three_header_beats,
           three_line_beats
           ));
    if (test_name == "link_rx_random" && (inits_done == 0 || resets_done == 0))
      fail("random run missed its init or its reset");
    if (test_name == "link_rx_random" && (aborts_with_beat == 0 || aborts_cut == aborts_with_beat ||
                                          aborts_whole == 0))
      fail("random run missed an abort case");
    if (test_name == "link_rx_random" && (short_flits == 0 || release_meets_beat0 == 0))
      fail("random run missed a short flit released as the next beat 0 reaches the decision");
    if (test_name == "link_rx_status_burst" &&
        (two_pass_tight == 0 || two_pass_held == 0 || release_meets_beat0 == 0))
      fail("status bursts missed a two-pass flit decided at the latest, a status held by the rule or a release with the next beat 0");
    if (!o_idle) fail("not idle after the drain");
    if (!o_drained) fail("flits of a link-down still held after the drain");
    $display(
        "RESULT %s: aborts cutting a flit %0d (%0d with a beat), with a last beat %0d, idle cycles %0d",
        test_name, aborts_cut, aborts_with_beat, aborts_whole, idle_high_cycles);
    $display(
        "RESULT %s: beats with three headers %0d, class 2 beats with three lines %0d, inits %0d, resets %0d",
        test_name, three_header_beats, three_line_beats, inits_done, resets_done);
    $display(
        "RESULT %s: flits %0d delivered %0d dropped %0d lines %0d verdicts %0d final copies %0d naks %0d",
        test_name, flits_total, model.delivered, model.dropped, lines_seen, verdicts_seen,
        finals_seen, naks_sent);
    $display(
        "RESULT %s: verdict latency after status, cycles: %0d with at most two errors per codeword, %0d otherwise",
        test_name, max_vd_latency_few, max_vd_latency_any);
    $display("RESULT %s: LL messages delivered %0d, repeats %0d", test_name, model.ll_delivered,
             model.repeats);
    $display(
        "RESULT %s: error episodes %0d, NAKs shared with an earlier episode %0d, NAK pending at most %0d cycles after the decision that opens an episode",
        test_name, model.naks, naks_shared, nak_rise_max);
    $display(
        "RESULT %s: idle flits sent as beat 0 alone %0d, their release with the next beat 0 at the decision %0d, and with its decision %0d",
        test_name, short_flits, release_meets_beat0, release_meets_take);
    $display(
        "RESULT %s: CRC term at most %0d cycles after its status, two-pass statuses %0d, held by the status rule %0d cycles, two-pass terms at the first beat %0d",
        test_name, term_wait_max, two_pass_statuses, two_pass_held, two_pass_tight);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
