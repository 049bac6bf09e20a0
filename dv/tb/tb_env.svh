typedef class kd_tests;

// Both adapters' agents, the lane models and the scoreboards, stepped once per cycle
class kd_env;
  bit nak_check = $test$plusargs("NAK_CHECK");
  virtual kd_tb_if vif[2];
  string test_name;
  int seed;
  int phy_dly;
  int skew_max;
  int reverse;
  longint unsigned trace_from;
  longint unsigned trace_to;
  bit no_axi;
  bit no_stream;
  bit no_ll;
  int stream_len_max;
  longint unsigned max_cycles;
  kd_rng rng;

  kd_lane_model lane[2];   // [d]: from side d to side 1-d
  kd_apb_agent apb[2];
  kd_axi_manager mgr[2];
  kd_axi_memory mem[2];
  kd_stream_source src[2];
  kd_stream_sink sink[2];
  kd_ll_source lls[2];
  kd_ll_monitor llm[2];
  kd_axi_sb axi_sb[2];     // [d]: side d's manager to side 1-d's memory
  kd_stream_sb str_sb[2];
  kd_ll_sb ll_sb[2];

  bit rst_hold[2];
  bit ll_force_relax[2];

  // LINK-DOWN TRACKING
  // A link-down is taken from the link-down interrupt, so that a retrain, which also lowers
  // o_link_up, keeps every request strict. The period lasts until o_link_up rises again.
  bit down_track[2];
  bit is_down[2];
  bit from_reset[2];
  bit irq_prev[2];
  longint unsigned down_at[2];
  longint unsigned up_at[2];
  int unsigned n_downs[2];
  longint unsigned ll_early_at[2];
  int cut_grace;
  bit was_up[2];
  bit ll_relaxed;
  longint unsigned ll_relax_until;
  int unsigned link_drops[2];
  string side_name[2];

  function new(virtual kd_tb_if a, virtual kd_tb_if b);
    vif[0] = a;
    vif[1] = b;
    side_name[0] = "A";
    side_name[1] = "B";
    rst_hold[0] = 1;
    rst_hold[1] = 1;
    is_down[0] = 1;
    is_down[1] = 1;
    from_reset[0] = 1;
    from_reset[1] = 1;
    cut_grace = 16;
  endfunction

  function void read_args();
    test_name = "e2e_basic";
    seed = 1;
    phy_dly = 8;
    max_cycles = 400000;
    skew_max = 4;
    reverse = -1;
    void'($value$plusargs("SKEW_MAX=%d", skew_max));
    // debug switches that silence one traffic kind
    no_axi = $test$plusargs("NO_AXI");
    no_stream = $test$plusargs("NO_STREAM");
    no_ll = $test$plusargs("NO_LL");
    stream_len_max = 0;
    void'($value$plusargs("STREAM_LEN_MAX=%d", stream_len_max));
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    void'($value$plusargs("REVERSE=%d", reverse));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("PHY_DLY=%d", phy_dly));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    if (phy_dly < 1) phy_dly = 1;
    if (phy_dly > 600) phy_dly = 600;
  endfunction

  function void build();
    bit [63:0] s;
    s   = 64'(seed) * 64'h1_0000_0001;
    rng = new(s ^ 64'h5EED);
    for (int d = 0; d < 2; d++) begin
      lane[d] = new(d, vif[d], vif[1-d], s + 64'(100 + d));
      lane[d].phy_dly = phy_dly;
      lane[d].sb_dly = phy_dly;
      lane[d].set_skew(skew_max);
      lane[d].reversed = (reverse < 0) ? rng.chance(1, 2) : reverse[0];
      axi_sb[d] = new($sformatf("axi %s>%s", side_name[d], side_name[1-d]));
      str_sb[d] = new($sformatf("stream %s>%s", side_name[d], side_name[1-d]));
      ll_sb[d] = new($sformatf("ll %s>%s", side_name[d], side_name[1-d]));
      lane[d].ll_sb = ll_sb[d];
      if (d == 1) begin
        lane[0].peer = lane[1];
        lane[1].peer = lane[0];
      end
      lane[d].trace_from = trace_from;
      lane[d].trace_to   = trace_to;
    end
    for (int i = 0; i < 2; i++) begin
      apb[i] = new($sformatf("apb %s", side_name[i]), vif[i]);
      mgr[i] = new(
          $sformatf(
              "axi manager %s", side_name[i]
          ),
          vif[i],
          s + 64'(200 + i),
          64'h0000_1000_0000_0000 * 64'(i + 1) + (64'(seed % 4096) << 24)
      );
      mem[i] = new($sformatf("axi memory %s", side_name[i]), vif[i], s + 64'(300 + i));
      src[i] = new($sformatf("stream source %s", side_name[i]), vif[i], s + 64'(400 + i));
      sink[i] = new($sformatf("stream sink %s", side_name[i]), vif[i], s + 64'(500 + i));
      lls[i] = new($sformatf("ll source %s", side_name[i]), vif[i], s + 64'(600 + i));
      llm[i] = new($sformatf("ll monitor %s", side_name[i]), vif[i]);
      mgr[i].sb = axi_sb[i];
      mem[i].sb = axi_sb[1-i];
      src[i].sb = str_sb[i];
      sink[i].sb = str_sb[1-i];
      lls[i].sb = ll_sb[i];
      llm[i].sb = ll_sb[1-i];
    end
  endfunction

  // Channel parameters are fixed by now; the scoreboards take the delay from here
  function void commit_channel();
    for (int d = 0; d < 2; d++) begin
      ll_sb[d].chan_delay = lane[d].chan_delay();
      $display("%s: PHY_DLY %0d, skew max %0d, reversed %0d, sideband delay %0d", lane[d].name,
               lane[d].phy_dly, lane[d].max_skew(), lane[d].reversed, lane[d].sb_dly);
    end
  endfunction

  // CYCLE LOOP
  task clock_loop();
    forever begin
      @(posedge vif[0].clk);
      tb_cycle++;
      #0.1;
      drive_all();
      @(negedge vif[0].clk);
      observe_all();
    end
  endtask

  function void drive_all();
    for (int i = 0; i < 2; i++) begin
      vif[i].rst_n  = !rst_hold[i];
      vif[i].leader = (i == 0);
    end
    for (int i = 0; i < 2; i++) begin
      apb[i].drive();
      mgr[i].drive();
      mem[i].drive();
      src[i].drive();
      sink[i].drive();
      lls[i].drive();
    end
    for (int d = 0; d < 2; d++) lane[d].drive();
  endfunction

  function void observe_all();
    bit up;
    for (int d = 0; d < 2; d++) lane[d].observe();
    // The NAK answer check runs where a test line asks for it with +NAK_CHECK
    if (nak_check) for (int d = 0; d < 2; d++) lane[d].check_naks();
    track_link();
    for (int i = 0; i < 2; i++) begin
      apb[i].observe();
      mgr[i].observe();
      mem[i].observe();
      src[i].observe();
      sink[i].observe();
      lls[i].observe();
      llm[i].observe();
    end

    // LL checks relax around any link drop: cut flits give aborted verdicts
    up = vif[0].link_up && vif[1].link_up;
    for (int i = 0; i < 2; i++) begin
      if (was_up[i] && !vif[i].link_up) begin
        link_drops[i]++;
        tb_note($sformatf("link down at %s", side_name[i]));
        if (!ll_relaxed) begin
          ll_sb[0].disrupt();
          ll_sb[1].disrupt();
        end
        ll_relaxed = 1;
      end
      if (!was_up[i] && vif[i].link_up) tb_note($sformatf("link up at %s", side_name[i]));
      was_up[i] = vif[i].link_up;
    end
    if (ll_relaxed && !up) ll_relax_until = tb_cycle + 300 + 2 * longint'(phy_dly);
    if (ll_relaxed && up && tb_cycle > ll_relax_until) ll_relaxed = 0;
    for (int d = 0; d < 2; d++) begin
      ll_sb[d].disrupt_mode = ll_relaxed || ll_force_relax[d];
      ll_sb[d].loose_mode = ll_force_relax[d];
      llm[1-d].relaxed = ll_sb[d].disrupt_mode;
    end
    ll_sb[0].process();
    ll_sb[1].process();
    str_sb[0].age();
    str_sb[1].age();

    if (tb_cycle >= max_cycles) begin
      tb_error($sformatf("watchdog: %0d cycles", tb_cycle));
      status();
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  endfunction

  // HELPERS
  task cycles(int n);
    repeat (n) @(posedge vif[0].clk);
  endtask

  function void local_reset(int i);
    mgr[i].local_reset();
    mem[i].local_reset();
    src[i].local_reset();
    sink[i].local_reset();
    lls[i].local_reset();
  endfunction

  // LINK STATE SEEN BY THE SCOREBOARDS
  function void track_link();
    for (int i = 0; i < 2; i++) begin
      if (!vif[i].rst_n) begin
        irq_prev[i] = 0;
        continue;
      end
      if (down_track[i] && vif[i].irq && !irq_prev[i] && !is_down[i]) begin
        tb_note($sformatf("link-down interrupt at %s", side_name[i]));
        link_down_event(i);
      end
      irq_prev[i] = vif[i].irq;
      axi_sb[i].link_edge = 0;
      str_sb[i].link_edge = 0;
      // LL input is held off from reset until link-up
      if (from_reset[i] && vif[i].ll_ready && ll_early_at[i] == 0) ll_early_at[i] = tb_cycle;

      // The bridges count the link as up from the first flit of a bring-up (link_down falls when
      // tx_en rises), which comes before o_link_up. A transfer taken up to UP_EDGE cycles before
      // that flit, or in its cycle, may go either way.
      if (is_down[i] && vif[i].tx_flit_start) begin
        is_down[i] = 0;
        up_at[i]   = tb_cycle;
        mgr[i].check_cut_done(down_at[i]);
        axi_sb[i].link_edge = 1;
        str_sb[i].link_edge = 1;
        axi_sb[i].relax_recent(tb_cycle - UP_EDGE);
        str_sb[i].relax_recent(tb_cycle - UP_EDGE);
        if (from_reset[i] && ll_early_at[i] != 0 && ll_early_at[i] + UP_EDGE < tb_cycle)
          tb_error($sformatf(
                   "o_ll_ready of %s high @%0d after reset, %0d cycles before its first flit",
                   side_name[i],
                   ll_early_at[i],
                   tb_cycle - ll_early_at[i]
                   ));
        from_reset[i]  = 0;
        ll_early_at[i] = 0;
      end
      axi_sb[i].link_down = is_down[i];
      str_sb[i].link_down = is_down[i];
    end
  endfunction

  // Everything outstanding at side i must now end as a link-down says
  function void link_down_event(int i);
    is_down[i] = 1;
    down_at[i] = tb_cycle;
    n_downs[i]++;
    mgr[i].cut(tb_cycle, tb_cycle + longint'(cut_grace));
    mem[i].link_down();
    for (int d = 0; d < 2; d++) begin
      axi_sb[d].disrupt();
      str_sb[d].disrupt();
      if (src[d].cur != null) src[d].cur.disrupted = 1;
    end
  endfunction

  // Reset of one adapter alone: its own state is gone, and the peer sees a restart
  function void reset_side(int i);
    rst_hold[i] = 1;
    is_down[i] = 1;
    from_reset[i] = 1;
    ll_early_at[i] = 0;
    down_at[i] = tb_cycle;
    for (int d = 0; d < 2; d++) begin
      axi_sb[d].disrupt();
      str_sb[d].disrupt();
      if (src[d].cur != null) src[d].cur.disrupted = 1;
    end
    mgr[1-i].disrupt();
    ll_sb[1-i].receiver_reset();
    local_reset(i);
  endfunction

  // The link-down interrupt is armed on both sides; W1C first, as an earlier link-down may be set
  task track_link_down();
    apb_write_both(REG_IRQ_STATUS, 32'h2);
    apb_write_both(REG_IRQ_ENABLE, 32'h2);
    down_track[0] = 1;
    down_track[1] = 1;
  endtask

  task rearm_link_down(int i);
    apb[i].write(REG_IRQ_STATUS, 32'h2);
    apb[i].write(REG_IRQ_ENABLE, 32'h2);
  endtask

  task reset_both(int n);
    rst_hold[0] = 1;
    rst_hold[1] = 1;
    for (int i = 0; i < 2; i++) begin
      is_down[i] = 1;
      from_reset[i] = 1;
    end
    local_reset(0);
    local_reset(1);
    cycles(n);
    rst_hold[0] = 0;
    rst_hold[1] = 0;
    cycles(2);
  endtask

  task apb_write_both(bit [11:0] addr, bit [31:0] data);
    fork
      apb[0].write(addr, data);
      apb[1].write(addr, data);
    join
  endtask

  task wait_link(int timeout, string what);
    int n;
    n = 0;
    while (!(vif[0].link_up && vif[1].link_up) && n < timeout) begin
      cycles(1);
      n++;
    end
    if (!(vif[0].link_up && vif[1].link_up)) begin
      tb_error($sformatf(
               "%s: link not up after %0d cycles (A %0d, B %0d)",
               what,
               timeout,
               vif[0].link_up,
               vif[1].link_up
               ));
      status();
      finish();
    end
    tb_note($sformatf("%s: link up after %0d cycles", what, n));
  endtask

  // Mode before link-up, then LINK_EN on both
  task bring_up(int fec, int width, int timeout = 60000);
    bit [31:0] v;
    apb[0].read(REG_ID, v);
    if (v != ID_VALUE) tb_error($sformatf("ID reads %08h", v));
    apb_write_both(REG_MODE_REQ, {29'h0, width[0], fec[1:0]});
    apb_write_both(REG_CTRL, 32'h1);
    wait_link(timeout, "bring-up");
    check_modes(fec, width, "bring-up");
  endtask

  // Both ends report the same mode in both directions
  task check_modes(int fec, int width, string what);
    bit [31:0] st[2];
    fork
      apb[0].read(REG_STATUS, st[0]);
      apb[1].read(REG_STATUS, st[1]);
    join
    for (int i = 0; i < 2; i++) begin
      if (int'(st[i][7:6]) != fec || int'(st[i][8]) != width || int'(st[i][10:9]) != fec ||
          int'(st[i][11]) != width)
        tb_error($sformatf(
                 "%s: STATUS of %s is %08h, expected %s both ways",
                 what,
                 side_name[i],
                 st[i],
                 mode_str(
                     fec, width
                 )
                 ));
      if (st[i][12] != (i == 0))
        tb_error($sformatf("%s: STATUS leader bit of %s is %0d", what, side_name[i], st[i][12]));
    end
  endtask

  function void set_errors(bit on);
    lane[0].err_en = on;
    lane[1].err_en = on;
  endfunction

  function void stop_all();
    for (int i = 0; i < 2; i++) begin
      mgr[i].stop = 1;
      src[i].stop = 1;
      lls[i].stop = 1;
    end
  endfunction

  function bit drained();
    for (int i = 0; i < 2; i++) begin
      if (mgr[i].outstanding() != 0 || src[i].busy() || lls[i].cur != null) return 0;
      if (mem[i].outstanding() != 0) return 0;
      if (str_sb[i].pending(0) != 0 || axi_sb[i].pending(0) != 0) return 0;
      if (!ll_sb[i].idle()) return 0;
    end
    return 1;
  endfunction

  // Everything in flight may be lost or cut from here on, never duplicated or reordered
  function void disrupt_bulk(bit on);
    for (int d = 0; d < 2; d++) begin
      axi_sb[d].disrupt_mode = on;
      str_sb[d].disrupt_mode = on;
      if (on) begin
        axi_sb[d].disrupt();
        str_sb[d].disrupt();
        mgr[d].disrupt();
        ll_sb[d].disrupt();
        if (src[d].cur != null) src[d].cur.disrupted = 1;
      end
    end
  endfunction

  // Stop every source and wait for all traffic to land
  task drain(int timeout = 40000);
    int n;
    stop_all();
    n = 0;
    while (!drained() && n < timeout) begin
      cycles(1);
      n++;
    end
    if (!drained()) begin
      tb_error($sformatf("drain: traffic still outstanding after %0d cycles", timeout));
      status();
    end else tb_note($sformatf("drained in %0d cycles", n));
  endtask

  function void status();
    for (int i = 0; i < 2; i++) begin
      $display(
          "status %s: link_up %0d, manager outstanding %0d (writes %0d, reads %0d), memory outstanding %0d, stream source busy %0d",
          side_name[i], vif[i].link_up, mgr[i].outstanding(), mgr[i].n_wr_out, mgr[i].n_rd_out,
          mem[i].outstanding(), src[i].busy());
      $display(
          "status %s>%s: stream pending %0d, axi pending %0d, ll spec %0d hidden %0d outstanding %0d final %0d obs %0d/%0d/%0d",
          side_name[i], side_name[1-i], str_sb[i].pending(0), axi_sb[i].pending(0),
          ll_sb[i].exp_spec.size(), ll_sb[i].exp_hidden.size(), ll_sb[i].outstanding.size(),
          ll_sb[i].pend_final.size(), ll_sb[i].obs_spec.size(), ll_sb[i].obs_final.size(),
          ll_sb[i].obs_verdict.size());
    end
  endfunction

  // COUNTERS
  task read_reg(int i, bit [11:0] addr, output bit [31:0] v);
    apb[i].read(addr, v);
  endtask

  // Receiver counters against what the lane model injected
  task check_rx_counters(bit check_crc_fail, bit check_corrected, bit check_lanes);
    bit [31:0] v;
    int rx;
    for (int d = 0; d < 2; d++) begin
      rx = 1 - d;
      if (check_crc_fail) begin
        apb[rx].read(REG_CNT_CRC_FAIL, v);
        if (longint'(v) != longint'(lane[d].n_fail))
          tb_error($sformatf(
                   "CNT_CRC_FAIL of %s is %0d, %0d flits were corrupted",
                   side_name[rx],
                   v,
                   lane[d].n_fail
                   ));
      end
      if (check_corrected) begin
        apb[rx].read(REG_CNT_CORRECTED, v);
        if (longint'(v) != longint'(lane[d].sym_corrected))
          tb_error($sformatf(
                   "CNT_CORRECTED of %s is %0d, %0d symbols were corrupted in correctable flits",
                   side_name[rx],
                   v,
                   lane[d].sym_corrected
                   ));
        apb[rx].read(REG_CNT_UNCORR, v);
        if (lane[d].n_uncorr == 0 && v != 0)
          tb_error($sformatf(
                   "CNT_UNCORR of %s is %0d, no flit had more than t errors", side_name[rx], v));
      end
      if (check_lanes) begin
        for (int l = 0; l < 18; l++) begin
          apb[rx].read(REG_CNT_LANE_ERR + 12'(4 * l), v);
          if (longint'(v) != longint'(lane[d].lane_corrected[l]))
            tb_error($sformatf(
                     "CNT_LANE_ERR[%0d] of %s is %0d, expected %0d",
                     l,
                     side_name[rx],
                     v,
                     lane[d].lane_corrected[l]
                     ));
        end
      end
    end
  endtask

  task print_counters();
    bit [31:0] v[2][9];
    string names[9];
    names = '{
        "CORRECTED",
        "UNCORR",
        "CRC_FAIL",
        "REPLAY",
        "LL_POISON",
        "BAD_ACK",
        "STREAM_DROP",
        "LL_FLUSH",
        "RETRAIN"
    };
    for (int i = 0; i < 2; i++)
      for (int k = 0; k < 9; k++) apb[i].read(REG_CNT_CORRECTED + 12'(4 * k), v[i][k]);
    for (int k = 0; k < 9; k++)
      $display("counter CNT_%-12s A %0d B %0d", names[k], v[0][k], v[1][k]);
  endtask

  // END OF TEST
  task finish();
    for (int d = 0; d < 2; d++) begin
      axi_sb[d].final_check();
      str_sb[d].final_check();
      ll_sb[d].final_check();
      llm[1-d].key_final_check();
      lane[d].report();
    end
    for (int i = 0; i < 2; i++) begin
      mgr[i].report();
      mem[i].report();
      $display("%s: %0d packets, %0d bytes; %s: %0d packets (%0d cut), %0d bytes; %s: %0d messages",
               src[i].name, src[i].n_pkts, src[i].n_bytes, sink[i].name, sink[i].n_pkts,
               sink[i].n_cut, sink[i].n_bytes, lls[i].name, lls[i].n_msgs);
    end
    $display("%0d cycles, %0d errors", tb_cycle, tb_errors);
    if (tb_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", tb_errors);
    end
  endtask

  task run_test();
    kd_tests t;
    kd_crc32::build();
    kd_gf::build();
    read_args();
    $display("test %s seed %0d PHY_DLY %0d", test_name, seed, phy_dly);
    build();
    if (!kd_crc32::self_check()) tb_error("CRC-32 self-check failed");
    if (!gf_self_check()) tb_error("Reed-Solomon self-check failed");
    for (int i = 0; i < 2; i++) begin
      mgr[i].idle_all();
      vif[i].rst_n = 0;
    end
    fork
      clock_loop();
    join_none
    t = new(this);
    t.run(test_name);
    finish();
  endtask

  // Encoded flits are codewords in every mode
  function bit gf_self_check();
    kd_flit f;
    int pos;
    f = new();
    for (int fec = 0; fec < 3; fec++) begin
      f.fec = fec;
      foreach (f.b[i]) f.b[i] = byte'(rng.below(256));
      f.seal();
      if (!f.crc_ok() || !f.rs_ok()) return 0;
      pos = rng.below(256);
      f.b[pos] ^= 8'h5A;
      if (fec > 0 && f.rs_ok()) return 0;
    end
    return 1;
  endfunction
endclass
