// Stream loopback: s_axis packets through the class line streams and a link model back to m_axis.
module tb_bridge_stream;
  import kd_pkg::*;

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned BEAT_BYTES_TB = 64;

  // ===================== DUT =====================
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_link_down = 1'b1;
  logic s_tvalid, s_tready;
  logic [511:0] s_tdata;
  logic [63:0] s_tkeep;
  logic s_tlast;
  logic [1:0] s_tdest;
  logic m_tvalid, m_tready;
  logic [511:0] m_tdata;
  logic [63:0] m_tkeep;
  logic m_tlast;
  logic [1:0] m_tdest;
  logic m_tuser;
  logic [3:0] tx_valid, tx_ready;
  kd_line_t [3:0] tx_line;
  logic [3:0] rx_valid, rx_ready;
  kd_line_t [3:0] rx_line;
  logic evt_drop;

  kd_stream dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_down    (i_link_down),
      .i_s_axis_tvalid(s_tvalid),
      .o_s_axis_tready(s_tready),
      .i_s_axis_tdata (s_tdata),
      .i_s_axis_tkeep (s_tkeep),
      .i_s_axis_tlast (s_tlast),
      .i_s_axis_tdest (s_tdest),
      .o_m_axis_tvalid(m_tvalid),
      .i_m_axis_tready(m_tready),
      .o_m_axis_tdata (m_tdata),
      .o_m_axis_tkeep (m_tkeep),
      .o_m_axis_tlast (m_tlast),
      .o_m_axis_tdest (m_tdest),
      .o_m_axis_tuser (m_tuser),
      .o_tx_valid     (tx_valid),
      .i_tx_ready     (tx_ready),
      .o_tx_line      (tx_line),
      .i_rx_valid     (rx_valid),
      .o_rx_ready     (rx_ready),
      .i_rx_line      (rx_line),
      .o_evt_drop     (evt_drop)
  );

  always #1 i_clk = ~i_clk;

  // ===================== STATE =====================
  typedef struct {
    byte unsigned data[$];
    int unsigned  first_epoch;
    bit           down_touch;   // a beat was taken while the link was down or just up
    bit           started;
  } pkt_t;

  int unsigned errors = 0;
  int seed = 1;
  int unsigned cycle = 0;
  int unsigned link_epoch = 0;
  int unsigned since_up = 0;
  int unsigned up_edge_starts = 0;  // packets started in the first cycle of link-up
  bit rst_seen = 0;
  int unsigned reset_edges = 0;

  pkt_t sent[CHANNELS][$];  // packets in channel order
  int unsigned plan_q[$];  // channels of packets not yet started
  int unsigned next_pkt[CHANNELS];  // packet being sent per channel
  int unsigned next_byte[CHANNELS];
  int unsigned active[$];  // channels with a packet in progress at the input
  int unsigned match_ptr[CHANNELS];  // first sent packet not yet delivered
  byte unsigned rx_bytes[$];  // packet being received at the output
  int unsigned rx_dest;
  bit rx_open = 0;
  int unsigned delivered = 0, cut_packets = 0, drops = 0, out_beats = 0, in_beats = 0;
  int unsigned bp_pct = 30;
  int unsigned out_bp_pct = 30;
  bit hold_out = 0;  // output held in the middle of a packet across a link-down
  int unsigned max_len = 600;
  int unsigned only_channel = CHANNELS;  // CHANNELS means all

  kd_line_t link_q[CHANNELS][$];
  bit rx_presented[CHANNELS];
  bit tx_open[CHANNELS];  // a message is open on the transmit side
  bit link_was_down = 1;
  bit s_shown = 0;
  int unsigned s_chan;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(0, 99) < pct);
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic int unsigned pick_length();
    case ($urandom_range(
        0, 7
    ))
      0: return $urandom_range(1, 8);
      1: return $urandom_range(1, 64);
      2: return 64 * $urandom_range(1, 4);
      3: return $urandom_range(65, 200);
      default: return $urandom_range(1, max_len);
    endcase
  endfunction

  task automatic plan(int unsigned packets);
    for (int n = 0; n < packets; n++) begin
      automatic pkt_t p;
      automatic int unsigned c;
      automatic int unsigned len = pick_length();
      c = (only_channel < CHANNELS) ? only_channel : $urandom_range(0, CHANNELS - 1);
      for (int k = 0; k < len; k++) p.data.push_back(8'($urandom));
      p.first_epoch = 0;
      p.down_touch = 0;
      p.started = 0;
      sent[c].push_back(p);
      plan_q.push_back(c);
    end
  endtask

  function automatic bit lossable(pkt_t p);
    return p.down_touch || (link_epoch != p.first_epoch) || !p.started;
  endfunction

  function automatic void clear_all();
    for (int c = 0; c < CHANNELS; c++) begin
      sent[c].delete();
      next_pkt[c]  = 0;
      next_byte[c] = 0;
      match_ptr[c] = 0;
      link_q[c].delete();
      rx_presented[c] = 0;
      tx_open[c] = 0;
    end
    plan_q.delete();
    active.delete();
    rx_bytes.delete();
    rx_open = 0;
    s_shown = 0;
  endfunction

  // Output packet against the channel's sent packets, skipping only lossable ones
  task automatic match_packet(int unsigned c, bit cut);
    int unsigned p = match_ptr[c];
    bit found = 0;
    while (p < sent[c].size() && !found) begin
      bit same = cut ? (rx_bytes.size() <= sent[c][p].data.size())
                     : (rx_bytes.size() == sent[c][p].data.size());
      if (same) begin
        foreach (rx_bytes[k]) if (rx_bytes[k] != sent[c][p].data[k]) same = 0;
      end
      if (same) begin
        found = 1;
      end else begin
        if (!lossable(sent[c][p])) begin
          fail($sformatf(
               "channel %0d packet %0d lost or altered (%0d bytes out, %0d sent)",
               c,
               p,
               rx_bytes.size(),
               sent[c][p].data.size()
               ));
          found = 1;
        end else p++;
      end
    end
    if (p >= sent[c].size()) fail($sformatf("channel %0d: output packet matches nothing sent", c));
    else if (cut && !lossable(sent[c][p])) fail("packet cut without a link-down");
    match_ptr[c] = p + 1;
  endtask

  // ===================== OBSERVE =====================
  always @(posedge i_clk) begin
    cycle++;
    if (reset_edges > 0 && (!i_rst_n || !rst_seen)) begin
      if (s_tready || rx_ready != '0) fail("ready high in reset or the first cycle after");
      if (m_tvalid) fail("valid high in reset or the first cycle after");
    end
    // valids towards the link layer are low from the second edge in reset
    if (reset_edges > 0 && !rst_seen && (tx_valid != '0)) fail("link valid high after an edge in reset");
    rst_seen = i_rst_n;
    if (!i_rst_n) reset_edges++;
    since_up = i_link_down ? 0 : since_up + 1;
    if (i_rst_n) begin
      if (evt_drop) drops++;
      // input beats
      if (s_tvalid && s_tready) begin
        automatic int unsigned c = s_chan;
        automatic int unsigned p = next_pkt[c];
        in_beats++;
        if (next_byte[c] == 0) begin
          sent[c][p].first_epoch = link_epoch;
          sent[c][p].started = 1;
        end
        // beats taken from the first cycle of link-up on are carried
        if (i_link_down) sent[c][p].down_touch = 1;
        else if (since_up == 1 && next_byte[c] == 0) up_edge_starts++;
        next_byte[c] += BEAT_BYTES_TB;
        if (next_byte[c] >= sent[c][p].data.size()) begin
          next_pkt[c]++;
          next_byte[c] = 0;
          foreach (active[k]) if (active[k] == c) active.delete(k);
        end
        s_shown = 0;
      end
      // output beats
      if (m_tvalid && m_tready) begin
        automatic int unsigned n = 0;
        out_beats++;
        if (rx_open && m_tdest != 2'(rx_dest)) fail("packets interleaved on m_axis");
        rx_dest = m_tdest;
        rx_open = !m_tlast;
        for (int b = 0; b < 64; b++) begin
          if (m_tkeep[b]) begin
            if (b != n) fail("tkeep not contiguous");
            n++;
            rx_bytes.push_back(m_tdata[8*b+:8]);
          end
        end
        if (!m_tlast && n != 64) fail("partial beat before tlast");
        if (m_tuser && !m_tlast) fail("tuser without tlast");
        if (m_tuser && n != 0) fail("cut packet ends with a data beat");
        if (!m_tuser && n == 0) fail("empty beat without tuser");
        if (m_tlast) begin
          if (m_tuser) cut_packets++;
          else delivered++;
          match_packet(m_tdest, m_tuser);
          rx_bytes.delete();
        end
      end
      // link model
      for (int c = 0; c < CHANNELS; c++) begin
        if (tx_valid[c] && tx_ready[c] && !i_link_down) begin
          if (tx_line[c].som == tx_open[c]) fail($sformatf("channel %0d line SOM sequence", c));
          if (!tx_line[c].eom && tx_line[c].bytes != 6'd63) fail("partial line before EOM");
          tx_open[c] = !tx_line[c].eom;
          link_q[c].push_back(tx_line[c]);
        end
        if (rx_valid[c] && rx_ready[c]) begin
          void'(link_q[c].pop_front());
          rx_presented[c] = 0;
        end
      end
    end
  end

  // ===================== DRIVE =====================
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      s_tvalid <= 0;
      m_tready <= 0;
      tx_ready <= '0;
      rx_valid <= '0;
      s_shown = 0;
      for (int c = 0; c < CHANNELS; c++) rx_presented[c] = 0;
      link_was_down = 1;
    end else begin
      if (link_was_down && !i_link_down) begin
        for (int c = 0; c < CHANNELS; c++) begin
          link_q[c].delete();
          rx_presented[c] = 0;
          tx_open[c] = 0;
        end
      end
      link_was_down = i_link_down;

      // input: beats of up to four packets interleaved
      if (!s_shown && chance(100 - bp_pct)) begin
        while (active.size() < CHANNELS && plan_q.size() != 0) begin
          automatic int unsigned c = plan_q[0];
          automatic bit busy = 0;
          foreach (active[k]) if (active[k] == c) busy = 1;
          if (busy) break;
          active.push_back(c);
          void'(plan_q.pop_front());
        end
        if (active.size() != 0) begin
          automatic int unsigned c = active[$urandom_range(0, active.size()-1)];
          automatic int unsigned p = next_pkt[c];
          automatic int unsigned left = sent[c][p].data.size() - next_byte[c];
          automatic logic [511:0] d = '0;
          automatic logic [63:0] keep = '0;
          for (int b = 0; b < 64; b++) begin
            if (b < left) begin
              d[8*b+:8] = sent[c][p].data[next_byte[c]+b];
              keep[b]   = 1;
            end
          end
          s_shown = 1;
          s_chan  = c;
          s_tdata <= d;
          s_tkeep <= keep;
          s_tlast <= (left <= 64);
          s_tdest <= 2'(c);
        end
      end
      s_tvalid <= s_shown;
      m_tready <= !hold_out && chance(100 - out_bp_pct);

      for (int c = 0; c < CHANNELS; c++) begin
        tx_ready[c] <= chance(100 - bp_pct);
        if (!rx_presented[c] && link_q[c].size() != 0 && !i_link_down && chance(100 - bp_pct))
          rx_presented[c] = 1;
        rx_valid[c] <= rx_presented[c];
        if (rx_presented[c]) rx_line[c] <= link_q[c][0];
      end
    end
  end

  // ===================== SEQUENCE =====================
  function automatic bit all_sent();
    return plan_q.size() == 0 && active.size() == 0;
  endfunction

  function automatic bit all_delivered();
    for (int c = 0; c < CHANNELS; c++) begin
      for (int p = match_ptr[c]; p < sent[c].size(); p++) if (!lossable(sent[c][p])) return 0;
    end
    return 1;
  endfunction

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited = 0;
    while (!(all_sent() && all_delivered() && !rx_open) && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
  endtask

  task automatic do_reset(int unsigned cycles);
    i_rst_n <= 0;
    repeat (cycles) @(posedge i_clk);
    clear_all();
    i_link_down <= 1;
    i_rst_n <= 1;
  endtask

  task automatic link_down_for(int unsigned cycles);
    i_link_down <= 1;
    link_epoch++;
    repeat (cycles) @(posedge i_clk);
    @(negedge i_clk);
    i_link_down <= 0;
  endtask

  initial begin
    int unsigned drops_before;
    int unsigned t0;
    int unsigned beats0;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    do_reset(4);

    // Input while down is discarded, from the first cycle after reset
    plan(10);
    repeat (300) @(posedge i_clk);
    if (drops == 0) fail("no beat discarded while the link was down");
    @(negedge i_clk);
    i_link_down <= 0;
    repeat (5) @(posedge i_clk);

    // All channels interleaved with backpressure everywhere
    drops_before = drops;
    plan(1500);
    wait_quiet(300000);
    if (drops != drops_before) fail("beats discarded while the link was up");

    // One channel at full rate, 1 KiB packets
    bp_pct = 0;
    out_bp_pct = 0;
    only_channel = 2;
    max_len = 1024;
    begin
      for (int n = 0; n < 150; n++) begin
        automatic pkt_t p;
        for (int k = 0; k < 1024; k++) p.data.push_back(8'($urandom));
        p.first_epoch = 0;
        p.down_touch = 0;
        p.started = 0;
        sent[2].push_back(p);
        plan_q.push_back(2);
      end
    end
    repeat (20) @(posedge i_clk);
    t0 = cycle;
    beats0 = out_beats;
    repeat (1500) @(posedge i_clk);
    $display("RESULT stream one channel at full rate: %0d beats in %0d cycles", out_beats - beats0,
             cycle - t0);
    if ((out_beats - beats0) * 100 < (cycle - t0) * 98) fail("one channel below full rate");
    wait_quiet(100000);
    only_channel = CHANNELS;
    max_len = 600;
    bp_pct = 30;
    out_bp_pct = 30;

    // Link-down in the middle of packets
    for (int episode = 0; episode < 15; episode++) begin
      plan(60);
      repeat ($urandom_range(20, 600)) @(posedge i_clk);
      @(negedge i_clk);
      link_down_for($urandom_range(3, 200));
    end
    wait_quiet(300000);

    // Output held from the middle of a packet until after the link is up again
    for (int episode = 0; episode < 10; episode++) begin
      automatic int unsigned waited = 0;
      plan(40);
      while (!rx_open && waited < 5000) begin
        @(posedge i_clk);
        waited++;
      end
      @(negedge i_clk);
      hold_out = 1;
      repeat (4) @(posedge i_clk);
      @(negedge i_clk);
      link_down_for($urandom_range(3, 40));
      repeat ($urandom_range(5, 60)) @(posedge i_clk);
      @(negedge i_clk);
      hold_out = 0;
    end
    wait_quiet(300000);

    // Reset in mid-traffic, then clean traffic
    plan(100);
    repeat ($urandom_range(100, 400)) @(posedge i_clk);
    @(negedge i_clk);
    do_reset(3);
    repeat (20) @(posedge i_clk);
    @(negedge i_clk);
    i_link_down <= 0;
    repeat (5) @(posedge i_clk);
    drops_before = drops;
    plan(300);
    wait_quiet(300000);
    if (drops != drops_before) fail("beats discarded while the link was up after reset");

    $display("RESULT stream packets delivered %0d, cut %0d, beats in %0d out %0d, dropped %0d",
             delivered, cut_packets, in_beats, out_beats, drops);
    $display("RESULT stream packets started in the first cycle of link-up %0d", up_edge_starts);
    if (up_edge_starts == 0) fail("no packet started in the first cycle of link-up");
    if (cut_packets == 0) fail("no packet was cut by a link-down");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
