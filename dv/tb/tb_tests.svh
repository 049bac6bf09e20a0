// Top-level test sequences, selected by +TEST
class kd_tests;
  kd_env env;
  kd_rng rng;
  static int probe_phase;  // window of the credit loop and slot space probes in tb_top

  // LL PROBES
  // Filled from tb_top in builds that keep the internal names (not KD_NETSIM)
  static bit ll_probe_on;
  static int fc_peak[2];  // final copy queue of the LL joiner
  static longint unsigned fc_peak_at[2];
  static longint unsigned fc_hist[2][17];
  static bit held_now[2];  // a window message is held in the packer
  static longint unsigned held_rise_at[2];
  static int unsigned held_rises[2];

  static function void probe_ll(int s, int fc_count, bit held);
    ll_probe_on = 1;
    if (fc_count > fc_peak[s]) begin
      fc_peak[s] = fc_count;
      fc_peak_at[s] = tb_cycle;
    end
    fc_hist[s][(fc_count > 16) ? 16 : fc_count]++;
    if (held && !held_now[s]) begin
      held_rise_at[s] = tb_cycle;
      held_rises[s]++;
    end
    held_now[s] = held;
  endfunction

  static function void fc_clear();
    for (int s = 0; s < 2; s++) begin
      fc_peak[s] = 0;
      fc_peak_at[s] = 0;
      for (int k = 0; k < 17; k++) fc_hist[s][k] = 0;
    end
  endfunction

  function new(kd_env env);
    this.env = env;
    rng = new(64'(env.seed) ^ 64'hC0FFEE);
  endfunction

  task run(string name);
    case (name)
      "e2e_basic": e2e_basic();
      "ll_cut": ll_cut(0);
      "ll_cut_x8": ll_cut(1);
      "fec16_storm": fec16_storm();
      "mode_walk": mode_walk();
      "stream_goodput": stream_goodput();
      "replay_goodput": replay_goodput();
      "dr1_replay_bulk_w1": dr1_replay_bulk_w1();
      "dr5_ll_b2b": dr5_ll_b2b();
      "dr6_lost_credit": dr6_lost_credit();
      "dr7_nak_wrap": dr7_nak_wrap();
      "hdr_corrupt": hdr_corrupt();
      "lost_ack_timeout": lost_ack_timeout();
      "ll_in_replayed_flit": ll_in_replayed_flit(0);
      "ll_in_replayed_flit_x8": ll_in_replayed_flit(1);
      "reset_a_mid_traffic": reset_a_mid_traffic();
      "link_down_up": link_down_up();
      "spare_repair": spare_repair();
      "mode_switch_replay": mode_switch_replay();
      "peer_restart": peer_restart();
      "link_disable_a": link_disable(0);
      "link_disable_b": link_disable(1);
      "reset_first_access": reset_first_access();
      "axi_single_beat": axi_single_beat();
      "axi_drain_slow": axi_drain_slow();
      "down_storm": down_storm();
      "align_lost_fec0": align_lost(0);
      "align_lost_fec16": align_lost(2);
      "align_slip_fec0": align_slip(0, 0, 2);
      "align_slip_x8_fec8": align_slip(1, 1, 3);
      default: begin
        bit found;
        run_signoff(name, found);
        if (!found) run_replay(name, found);
        if (!found) run_ll(name, found);
        if (!found) run_corner(name, found);
        if (!found) run_aimed(name, found);
        if (!found) run_window(name, found);
        if (!found) run_ll_final(name, found);
        if (!found) run_x8full(name, found);
        if (!found) run_retrain_ll(name, found);
        if (!found) run_fc_review(name, found);
        if (!found) run_bringup(name, found);
        if (!found) run_bringup_late(name, found);
        if (!found) tb_error($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  // SETUP
  // Tests that need a longer channel raise PHY_DLY to their own minimum
  task setup(int min_dly);
    if (env.phy_dly < min_dly) begin
      tb_note($sformatf("PHY_DLY raised from %0d to %0d for this test", env.phy_dly, min_dly));
      env.phy_dly = min_dly;
      for (int d = 0; d < 2; d++) begin
        env.lane[d].phy_dly = min_dly;
        // the sideband keeps at most 32 cycles so that bring-up time-outs stay as in normal runs
        env.lane[d].sb_dly  = (min_dly > 32) ? 32 : min_dly;
      end
    end
    env.commit_channel();
    env.reset_both(20);
  endtask

  function void traffic(bit axi, bit stream, bit ll, bit saturate);
    if (env.no_axi) axi = 0;
    if (env.no_stream) stream = 0;
    if (env.no_ll) ll = 0;
    for (int i = 0; i < 2; i++) begin
      env.mgr[i].wr_en = axi;
      env.mgr[i].rd_en = axi;
      env.mgr[i].stop = 0;
      env.src[i].en = stream;
      env.src[i].stop = 0;
      env.lls[i].en = ll;
      env.lls[i].stop = 0;
      if (env.stream_len_max > 0 && env.src[i].len_max > env.stream_len_max)
        env.src[i].len_max = env.stream_len_max;
      if (saturate) begin
        env.mgr[i].aw_gap_pct = 0;
        env.mgr[i].ar_gap_pct = 0;
        env.mgr[i].w_gap_pct = 0;
        env.mgr[i].bready_pct = 100;
        env.mgr[i].rready_pct = 100;
        env.mem[i].awready_pct = 100;
        env.mem[i].wready_pct = 100;
        env.mem[i].arready_pct = 100;
        env.mem[i].b_dly_max = 2;
        env.mem[i].r_dly_max = 2;
        env.mem[i].r_gap_pct = 0;
        env.src[i].gap_pct = 0;
        env.src[i].pkt_gap_pct = 0;
        env.sink[i].ready_pct = 100;
      end
    end
  endfunction

  function void symbol_errors(int permille, int min_n, int max_n);
    for (int d = 0; d < 2; d++) begin
      env.lane[d].sym_permille = permille;
      env.lane[d].sym_min = min_n;
      env.lane[d].sym_max = max_n;
    end
  endfunction

  function void add_targets(int d, kd_sel_e sel, int arg, kd_act_e act, int n, int skip_lo,
                            int skip_hi);
    kd_target t;
    for (int k = 0; k < n; k++) begin
      t = new(sel, arg, act, 1, rng.range(skip_lo, skip_hi));
      env.lane[d].add_target(t);
    end
  endfunction

  task wait_targets(int timeout);
    int n;
    n = 0;
    while ((env.lane[0].targets.size() > 0 || env.lane[1].targets.size() > 0) && n < timeout) begin
      env.cycles(10);
      n += 10;
    end
    if (env.lane[0].targets.size() > 0 || env.lane[1].targets.size() > 0)
      tb_error($sformatf(
               "aimed corruption not all applied after %0d cycles (%0d and %0d left)",
               timeout,
               env.lane[0].targets.size(),
               env.lane[1].targets.size()
               ));
  endtask

  task read_both(bit [11:0] addr, output bit [31:0] v[2]);
    bit [31:0] a;
    bit [31:0] b;
    fork
      env.apb[0].read(addr, a);
      env.apb[1].read(addr, b);
    join
    v[0] = a;
    v[1] = b;
  endtask

  // Errors off, traffic drained, then the receivers' counters against the lane model
  task finish_traffic(bit crc_fail, bit corrected, bit lanes);
    env.set_errors(0);
    env.drain();
    env.cycles(300 + 2 * env.phy_dly);
    env.check_rx_counters(crc_fail, corrected, lanes);
    env.print_counters();
  endtask

  task expect_no_replays(string what);
    bit [31:0] v[2];
    read_both(REG_CNT_REPLAY, v);
    for (int i = 0; i < 2; i++) begin
      if (v[i] != 0)
        tb_error($sformatf("%s: CNT_REPLAY of %s is %0d", what, env.side_name[i], v[i]));
      if (env.lane[i].n_replays != 0)
        tb_error(
            $sformatf(
            "%s: %0d replays seen at the pins of %s", what, env.lane[i].n_replays, env.side_name[i]
            ));
    end
  endtask

  task request_switch(int side, int fec, int width);
    tb_note($sformatf("MODE_REQ of %s: %s", env.side_name[side], mode_str(fec, width)));
    env.apb[side].write(REG_MODE_REQ, {29'h0, width[0], fec[1:0]});
  endtask

  // Both adapters idle in the target mode both ways
  task wait_switch(int fec, int width, int timeout);
    bit [31:0] st[2];
    bit [31:0] irq[2];
    int n;
    bit done;
    n = 0;
    done = 0;
    while (!done && n < timeout) begin
      env.cycles(50);
      n += 50;
      read_both(REG_STATUS, st);
      done = 1;
      for (int i = 0; i < 2; i++)
      if (st[i][5] || int'(st[i][7:6]) != fec || int'(st[i][8]) != width ||
            int'(st[i][10:9]) != fec || int'(st[i][11]) != width)
        done = 0;
    end
    if (!done) begin
      tb_error($sformatf(
               "switch to %s not done after %0d cycles (STATUS %08h, %08h)",
               mode_str(
                   fec, width
               ),
               timeout,
               st[0],
               st[1]
               ));
      return;
    end
    env.cycles(8 * 8);
    for (int d = 0; d < 2; d++)
      if (env.lane[d].pred_fec != fec || env.lane[d].pred_width != width)
        tb_error($sformatf(
                 "%s: flits are sent in %s after the switch to %s",
                 env.lane[d].name,
                 mode_str(
                     env.lane[d].pred_fec, env.lane[d].pred_width
                 ),
                 mode_str(
                     fec, width
                 )
                 ));
    read_both(REG_IRQ_STATUS, irq);
    for (int i = 0; i < 2; i++) begin
      if (!irq[i][6])
        tb_error($sformatf(
                 "IRQ_STATUS of %s is %08h after a switch, mode-switch-done not set",
                 env.side_name[i],
                 irq[i]
                 ));
      env.apb[i].write(REG_IRQ_STATUS, 32'h40);
    end
    tb_note($sformatf("switch to %s done after %0d cycles", mode_str(fec, width), n));
  endtask

  function int worst_ll();
    int w;
    w = env.ll_sb[0].h_lat.worst();
    if (env.ll_sb[1].h_lat.worst() > w) w = env.ll_sb[1].h_lat.worst();
    return w;
  endfunction

  function void print_ll_hist();
    for (int d = 0; d < 2; d++) begin
      env.ll_sb[d].h_lat.print();
      env.ll_sb[d].h_tx.print();
      env.ll_sb[d].h_rx.print();
    end
  endfunction

  function void print_payload_share();
    for (int d = 0; d < 2; d++)
    $display(
        "%s: payload in %0d of %0d flits (%0.1f%%)",
        env.lane[d].name,
        env.lane[d].n_payload,
        env.lane[d].n_flits,
        100.0 * real'(env.lane[d].n_payload) /
               real'((env.lane[d].n_flits == 0) ? 1 : env.lane[d].n_flits)
    );
  endfunction

  // TESTS

  task e2e_basic();
    bit [31:0] v[2];
    setup(0);
    env.apb_write_both(REG_IRQ_ENABLE, 32'h1);
    env.bring_up(0, 0);
    read_both(REG_IRQ_STATUS, v);
    for (int i = 0; i < 2; i++) begin
      if (!v[i][0] || !env.vif[i].irq)
        tb_error($sformatf(
                 "after link-up IRQ_STATUS of %s is %08h and o_irq %0d",
                 env.side_name[i],
                 v[i],
                 env.vif[i].irq
                 ));
    end
    env.apb_write_both(REG_IRQ_STATUS, 32'h1);
    env.cycles(2);
    for (int i = 0; i < 2; i++)
      if (env.vif[i].irq)
        tb_error($sformatf("o_irq of %s still set after the W1C write", env.side_name[i]));
    env.apb_write_both(REG_IRQ_ENABLE, 32'h0);

    traffic(1, 1, 1, 0);
    env.lls[0].rate_pct = 10;
    env.lls[1].rate_pct = 10;
    symbol_errors(15, 0, 2);
    env.lane[0].burst_permille = 3;
    env.lane[1].burst_permille = 3;
    env.set_errors(1);
    env.cycles(20000);
    finish_traffic(1, 0, 0);
    read_both(REG_CNT_BAD_ACK, v);
    for (int i = 0; i < 2; i++)
      if (v[i] != 0) tb_error($sformatf("CNT_BAD_ACK of %s is %0d", env.side_name[i], v[i]));
    for (int d = 0; d < 2; d++)
      if (env.lane[d].n_fail > 0 && env.lane[d].n_replays == 0)
        tb_error($sformatf(
                 "%s: %0d flits were corrupted and no replay was seen",
                 env.lane[d].name,
                 env.lane[d].n_fail
                 ));
  endtask

  task ll_cut(bit x8);
    int w;
    setup(0);
    env.bring_up(2, x8);
    traffic(1, 1, 1, 1);
    env.lls[0].rate_pct = 12;
    env.lls[1].rate_pct = 12;
    env.cycles(20000);
    print_payload_share();
    finish_traffic(1, 1, 0);
    print_ll_hist();
    w = worst_ll();
    // the channel delay taken out is PHY_DLY plus the largest lane skew
    $display("worst LL latency %0d cycles with PHY_DLY and skew excluded, %0d with PHY_DLY alone",
             w, w + env.lane[0].max_skew());
    // the requirement names no width, so x8 is held to the same 14 cycles
    $display("RESULT %s %0d cycles target 14", x8 ? "ll_cut_x8" : "ll_cut", w);
    if (w > 14) tb_error($sformatf("LL latency %0d cycles exceeds 14", w));
    if (env.ll_sb[0].h_lat.n == 0 || env.ll_sb[1].h_lat.n == 0) tb_error("no LL latency samples");
    // Without errors every verdict is a fast-path one, so each must come within 10 cycles, also when a
    // flit at x8 owes two verdicts at once
    w = env.ll_sb[0].h_v2.worst();
    if (env.ll_sb[1].h_v2.worst() > w) w = env.ll_sb[1].h_v2.worst();
    $display("RESULT %s_verdict %0d cycles target 10", x8 ? "ll_cut_x8" : "ll_cut", w);
    if (w > 10) tb_error($sformatf("verdict %0d cycles after the last beat without errors", w));
    if (env.ll_sb[0].h_v2.n == 0 || env.ll_sb[1].h_v2.n == 0) tb_error("no verdict latency samples");
  endtask

  task fec16_storm();
    int w2;
    int w8;
    setup(32);
    env.bring_up(2, 0);
    traffic(1, 1, 1, 0);
    env.lls[0].rate_pct = 25;
    env.lls[1].rate_pct = 25;
    symbol_errors(1000, 0, 8);
    env.set_errors(1);
    env.cycles(20000);
    finish_traffic(1, 1, 1);
    expect_no_replays("fec16_storm");
    for (int d = 0; d < 2; d++) begin
      if (env.lane[d].n_gaps != 0 || env.lane[d].n_cut != 0)
        tb_error($sformatf(
                 "%s: %0d gaps and %0d cut flits while the link was up",
                 env.lane[d].name,
                 env.lane[d].n_gaps,
                 env.lane[d].n_cut
                 ));
      env.ll_sb[d].h_v2.print();
      env.ll_sb[d].h_v8.print();
    end
    w2 = env.ll_sb[0].h_v2.worst();
    if (env.ll_sb[1].h_v2.worst() > w2) w2 = env.ll_sb[1].h_v2.worst();
    w8 = env.ll_sb[0].h_v8.worst();
    if (env.ll_sb[1].h_v8.worst() > w8) w8 = env.ll_sb[1].h_v8.worst();
    if (w2 > w8) w8 = w2;
    $display("RESULT fec16_storm_verdict_2err %0d cycles target 10", w2);
    $display("RESULT fec16_storm_verdict %0d cycles target 40", w8);
    if (w2 > 10)
      tb_error($sformatf("verdict %0d cycles after the last beat with <= 2 errors per codeword", w2
               ));
    if (w8 > 40) tb_error($sformatf("verdict %0d cycles after the last beat", w8));
    if (env.ll_sb[0].h_v2.n == 0 || env.ll_sb[0].h_v8.n == 0)
      tb_error("verdict latency buckets not both hit");
  endtask

  // Payload gaps are labelled by the phase in which they start: a switch, from the MODE_REQ write
  // until both directions run in the new mode, or recovery from injected errors between switches
  function void label_gaps(int kind);
    env.lane[0].gap_kind = kind;
    env.lane[1].gap_kind = kind;
  endfunction

  function int gap_of(int kind);
    return (env.lane[0].kind_gap[kind] > env.lane[1].kind_gap[kind]) ? env.lane[0].kind_gap[kind] :
        env.lane[1].kind_gap[kind];
  endfunction

  // Between switches, uncorrectable flits and symbol errors force replays. While a switch runs the
  // errors stay correctable, so that a payload gap there belongs to the switch alone, and none are
  // injected when either mode is FEC off.
  function void walk_errors(int from_fec, int to_fec, bit in_switch);
    for (int d = 0; d < 2; d++) env.lane[d].uncorr_ppm = in_switch ? 0 : 2000;
    if (in_switch) symbol_errors(1000, 0, 8);
    else symbol_errors(10, 0, 2);
    env.set_errors(!in_switch || (from_fec != 0 && to_fec != 0));
  endfunction

  task mode_walk();
    int steps[6][3];
    int fec;
    int switch_gap;
    int recovery_gap;
    int recovery_bound;
    steps = '{'{1, 0, 0}, '{2, 0, 1}, '{2, 1, 0}, '{2, 0, 1}, '{1, 0, 0}, '{0, 0, 1}};
    // No recovery gap is specified. A lost NAK stops new payload once 64 flits are unacked, until
    // the timeout replay REPLAY_TIMEOUT cycles after the last ack progress.
    recovery_bound = 1024 + 4 * env.lane[0].chan_delay() + 64;
    setup(0);
    env.bring_up(0, 0);
    traffic(1, 1, 1, 1);
    env.lls[0].rate_pct = 10;
    env.lls[1].rate_pct = 10;
    for (int d = 0; d < 2; d++) env.lane[d].sb_corrupt_ppm = 2000;
    fec = 0;
    walk_errors(fec, fec, 0);
    env.cycles(1000);
    label_gaps(GAP_RECOVERY);
    foreach (steps[k]) begin
      env.cycles(3000);
      // a recovery still running when the errors change ends before the request
      walk_errors(fec, steps[k][0], 1);
      env.cycles(recovery_bound);
      label_gaps(GAP_SWITCH);
      request_switch(steps[k][2], steps[k][0], steps[k][1]);
      wait_switch(steps[k][0], steps[k][1], 40000);
      label_gaps(GAP_RECOVERY);
      env.check_modes(steps[k][0], steps[k][1], "mode_walk");
      fec = steps[k][0];
      walk_errors(fec, fec, 0);
    end
    env.cycles(3000);
    label_gaps(GAP_NONE);
    for (int d = 0; d < 2; d++)
      $display(
          "%s: longest payload gap %0d cycles in a switch (ending @%0d), %0d cycles in recovery (ending @%0d)",
          env.lane[d].name,
          env.lane[d].kind_gap[GAP_SWITCH],
          env.lane[d].kind_gap_at[GAP_SWITCH],
          env.lane[d].kind_gap[GAP_RECOVERY],
          env.lane[d].kind_gap_at[GAP_RECOVERY]
      );
    switch_gap   = gap_of(GAP_SWITCH);
    recovery_gap = gap_of(GAP_RECOVERY);
    $display("RESULT mode_walk_gap %0d cycles target 256", switch_gap);
    $display("RESULT mode_walk_recovery_gap %0d cycles, no bound stated, derived bound %0d",
             recovery_gap, recovery_bound);
    if (switch_gap > 256)
      tb_error($sformatf("%0d cycles without payload during a switch", switch_gap));
    if (recovery_gap > recovery_bound)
      tb_error($sformatf(
               "%0d cycles without payload in recovery from errors, derived bound %0d",
               recovery_gap,
               recovery_bound
               ));
    for (int d = 0; d < 2; d++)
      if (env.lane[d].switches.size() != 6)
        tb_error($sformatf(
                 "%s: %0d switches seen, expected 6", env.lane[d].name, env.lane[d].switches.size()
                 ));
    finish_traffic(0, 0, 0);
  endtask

  task stream_goodput();
    real rate[2];
    real pct;
    setup(32);
    env.bring_up(2, 0);
    traffic(0, 1, 0, 1);
    env.src[1].en = 0;
    env.src[0].len_min = 1024;
    env.src[0].len_max = 1024;
    env.src[0].dest_mask = 1;
    symbol_errors(1000, 0, 8);
    env.set_errors(1);
    for (int k = 0; k < 2; k++) begin
      if (k == 1) env.src[0].dest_mask = 4'hF;
      env.cycles(3000);
      env.sink[1].window_start();
      probe_phase = k + 1;
      env.cycles(12000);
      probe_phase = 0;
      env.sink[1].window_stop();
      rate[k] = env.sink[1].window_rate();
    end
    finish_traffic(1, 1, 1);
    probe_phase = 3;
    env.cycles(2);
    expect_no_replays("stream_goodput");
    for (int k = 0; k < 2; k++) begin
      pct = 100.0 * rate[k] / 54.0;
      $display("RESULT stream_goodput_%0dch %0.2f %% target 97", (k == 0) ? 1 : 4, pct);
      if (pct < 97.0)
        tb_error($sformatf(
                 "stream goodput %0.2f%% of 207.36 Gb/s with %0d channel(s)", pct, (k == 0) ? 1 : 4
                 ));
    end
  endtask

  task replay_goodput();
    real rate  [2];
    real ratio;
    setup(32);
    env.bring_up(1, 0);
    traffic(0, 1, 0, 1);
    env.src[1].en = 0;
    env.src[0].len_min = 1024;
    env.src[0].len_max = 1024;
    for (int k = 0; k < 2; k++) begin
      if (k == 1) begin
        env.lane[0].uncorr_ppm = 1000;
        env.lane[1].uncorr_ppm = 1000;
        env.set_errors(1);
      end
      env.cycles(3000);
      env.sink[1].window_start();
      env.cycles(k == 0 ? 20000 : 40000);
      env.sink[1].window_stop();
      rate[k] = env.sink[1].window_rate();
      $display("window %0d: %0.2f bytes per cycle (%0.2f%% of the 8-parity slot space)", k,
               rate[k], 100.0 * rate[k] / 58.0);
    end
    finish_traffic(0, 0, 0);
    ratio = (rate[0] > 0.0) ? 100.0 * rate[1] / rate[0] : 0.0;
    $display("uncorrectable flits: %0d A>B, %0d B>A; replays %0d and %0d", env.lane[0].n_fail,
             env.lane[1].n_fail, env.lane[0].n_replays, env.lane[1].n_replays);
    $display("RESULT replay_goodput %0.2f %% target 95", ratio);
    if (ratio < 95.0) tb_error($sformatf("goodput with errors is %0.2f%% of the clean run", ratio));
    if (env.lane[0].n_fail == 0) tb_error("no uncorrectable flit was injected");
  endtask

  task dr1_replay_bulk_w1();
    setup(0);
    env.bring_up(0, 0);
    traffic(1, 1, 1, 1);
    env.lls[0].rate_pct = 40;
    env.lls[1].rate_pct = 40;
    for (int k = 0; k < 12; k++) begin
      for (int d = 0; d < 2; d++) begin
        add_targets(d, TG_PAYLOAD_NO_LL, 0, TA_FAIL, 1, 30, 80);
        add_targets(d, TG_PAYLOAD_LL, 0, TA_FAIL, 1, 30, 80);
      end
    end
    env.set_errors(1);
    wait_targets(60000);
    env.cycles(2000);
    finish_traffic(1, 0, 0);
    for (int d = 0; d < 2; d++) begin
      if (env.lane[d].n_replay_w1 == 0)
        tb_error($sformatf("%s: no resent flit with bulk in words 1 to 15", env.lane[d].name));
      if (env.lane[d].n_replay_ll == 0)
        $display("cover not hit: %s resent no flit with a fresh LL message", env.lane[d].name);
      if (env.lane[d].n_inserted_ll == 0)
        $display("cover not hit: %s inserted no LL flit before a resent flit", env.lane[d].name);
    end
  endtask

  task dr5_ll_b2b();
    int w;
    setup(0);
    env.bring_up(0, 0);
    traffic(1, 1, 1, 1);
    env.lls[0].rate_pct = 100;
    env.lls[1].rate_pct = 100;
    env.cycles(10000);
    finish_traffic(1, 0, 0);
    print_ll_hist();
    w = worst_ll();
    for (int d = 0; d < 2; d++)
      $display(
          "%s: %0d LL messages in %0d flits",
          env.ll_sb[d].name,
          env.ll_sb[d].n_sent,
          env.lane[d].n_flits
      );
    $display("RESULT dr5_ll_b2b %0d cycles target 14", w);
    if (w > 14) tb_error($sformatf("back-to-back LL latency %0d cycles exceeds 14", w));
  endtask

  task dr6_lost_credit();
    longint unsigned beats;
    longint unsigned bytes;
    int n;
    int quiet;
    setup(0);
    env.bring_up(0, 0);
    traffic(0, 0, 0, 1);
    env.src[0].en = 1;
    env.src[0].dest_mask = 1;
    env.src[0].len_min = 1024;
    env.src[0].len_max = 1024;
    env.sink[1].ready_pct = 0;

    // exhaust channel 0's credit
    quiet = 0;
    n = 0;
    beats = env.src[0].n_beats;
    while (quiet < 400 && n < 20000) begin
      env.cycles(10);
      n += 10;
      if (env.src[0].n_beats == beats) quiet += 10;
      else quiet = 0;
      beats = env.src[0].n_beats;
    end
    if (quiet < 400) tb_error("stream channel 0 never ran out of credit");
    tb_note($sformatf("channel 0 stalled after %0d beats", beats));

    // lose every credit report of class 4 while the receiver drains
    add_targets(1, TG_CREDIT_CLASS, 4, TA_FAIL, 1, 0, 0);
    env.lane[1].targets[0].count = 1000000;
    env.set_errors(1);
    env.sink[1].ready_pct = 100;
    quiet = 0;
    n = 0;
    bytes = env.sink[1].n_bytes;
    while (quiet < 600 && n < 20000) begin
      env.cycles(10);
      n += 10;
      if (env.sink[1].n_bytes == bytes) quiet += 10;
      else quiet = 0;
      bytes = env.sink[1].n_bytes;
    end
    tb_note($sformatf("receiver drained; %0d class-4 reports lost", env.lane[1].targets[0].hits));
    if (env.lane[1].targets[0].hits == 0) tb_error("no credit report of class 4 was corrupted");
    env.lane[1].targets = {};

    // the refresh must bring the credit back
    env.src[0].limit = int'(env.src[0].n_pkts) + 40;
    n = 0;
    while ((env.src[0].n_pkts < env.src[0].limit || env.src[0].busy()) && n < 30000) begin
      env.cycles(10);
      n += 10;
    end
    if (env.src[0].n_pkts < env.src[0].limit || env.src[0].busy())
      tb_error($sformatf(
               "only %0d of %0d packets sent in %0d cycles after the lost credit reports",
               env.src[0].n_pkts,
               env.src[0].limit,
               n
               ));
    finish_traffic(1, 0, 0);
  endtask

  task dr7_nak_wrap();
    int n;
    int naks;
    int newest;
    int ack_full;
    int outstanding;
    setup(256);
    env.bring_up(0, 0);
    traffic(0, 0, 0, 1);
    env.src[0].en = 1;
    add_targets(0, TG_SEQ, 1020, TA_FAIL, 1, 0, 0);
    env.set_errors(1);
    n = 0;
    while (env.lane[0].targets.size() > 0 && n < 100000) begin
      env.cycles(4);
      n += 4;
    end
    if (env.lane[0].targets.size() > 0) begin
      tb_error("payload sequence 1020 was never sent");
      return;
    end
    naks = env.lane[1].n_naks;
    n = 0;
    while (env.lane[1].n_naks == naks && n < 5000) begin
      env.cycles(1);
      n++;
    end
    if (env.lane[1].n_naks == naks) tb_error("no NAK after the corrupted flit");
    // the window as A holds it when the NAK reaches its receive pins
    env.cycles(env.lane[1].chan_delay());
    newest = (env.lane[0].expect_new + 1023) % 1024;
    ack_full = (newest - ((newest - env.lane[1].last_nak_ack) % 128 + 128) % 128 + 1024) % 1024;
    outstanding = (newest - ack_full + 1024) % 1024;
    $display("NAK names sequence %0d with %0d flits outstanding when it reaches A (newest %0d)",
             ack_full, outstanding, newest);
    if (ack_full != 1019) tb_error($sformatf("NAK names %0d, expected 1019", ack_full));
    // the replay must resend the whole window, 1020 up to the newest flit
    env.cycles(2 * env.lane[0].chan_delay() + 400);
    begin
      int k;
      k = -1;
      foreach (env.lane[0].replay_first[i]) if (env.lane[0].replay_first[i] == 1020) k = i;
      if (k < 0) tb_error("no replay from sequence 1020");
      else begin
        $display("replay from 1020 resent %0d flits", env.lane[0].replay_len[k]);
        if (env.lane[0].replay_len[k] != 64)
          tb_error($sformatf(
                   "replay from 1020 resent %0d flits, the case needs a full window of 64",
                   env.lane[0].replay_len[k]
                   ));
      end
    end
    env.cycles(3000);
    finish_traffic(1, 0, 0);
    if (env.lane[0].n_replays == 0) tb_error("no replay seen after the NAK");
  endtask

  task hdr_corrupt();
    bit [31:0] v[2];
    setup(0);
    env.bring_up(0, 0);
    traffic(1, 1, 1, 0);
    for (int k = 0; k < 40; k++) begin
      add_targets(0, TG_ANY, 0, TA_HEADER, 1, 20, 120);
      add_targets(1, TG_ANY, 0, TA_HEADER, 1, 20, 120);
    end
    env.set_errors(1);
    wait_targets(60000);
    env.cycles(2000);
    finish_traffic(1, 0, 0);
    read_both(REG_CNT_BAD_ACK, v);
    for (int i = 0; i < 2; i++)
      if (v[i] != 0) tb_error($sformatf("CNT_BAD_ACK of %s is %0d", env.side_name[i], v[i]));
  endtask

  task lost_ack_timeout();
    bit [31:0] v[2];
    int replays;
    setup(0);
    env.bring_up(0, 0);
    env.apb_write_both(REG_REPLAY_TIMEOUT, 300);
    traffic(0, 1, 0, 1);
    env.src[1].en = 0;
    env.cycles(2000);
    env.apb_write_both(REG_CNT_REPLAY, 0);
    replays = env.lane[0].n_replays;
    // no header from B gets through for about 1,000 cycles
    add_targets(1, TG_ANY, 0, TA_FAIL, 1, 0, 0);
    env.lane[1].targets[0].count = 250;
    env.set_errors(1);
    wait_targets(5000);
    env.cycles(2000);
    read_both(REG_CNT_REPLAY, v);
    if (v[0] == 0) tb_error("CNT_REPLAY of A is 0 after acks were lost");
    if (env.lane[0].n_replays == replays) tb_error("no timeout replay seen at the pins of A");
    finish_traffic(1, 0, 0);
    read_both(REG_CNT_RETRAIN, v);
    if (v[0] != 0) tb_error($sformatf("CNT_RETRAIN of A is %0d", v[0]));
  endtask

  task ll_in_replayed_flit(bit x8);
    setup(0);
    env.bring_up(0, x8);
    traffic(1, 1, 1, 1);
    env.lls[0].rate_pct = 50;
    env.lls[1].rate_pct = 50;
    for (int k = 0; k < 10; k++) begin
      add_targets(0, TG_PAYLOAD_LL, 0, TA_FAIL, 1, 20, 60);
      add_targets(1, TG_PAYLOAD_LL, 0, TA_FAIL, 1, 20, 60);
    end
    env.set_errors(1);
    wait_targets(60000);
    env.cycles(2000);
    finish_traffic(1, 0, 0);
    for (int d = 0; d < 2; d++) begin
      if (env.ll_sb[d].n_verdicts[LLV_BAD] < 10)
        tb_error($sformatf(
                 "%s: %0d verdicts for CRC failure, 10 flits with LL were corrupted",
                 env.ll_sb[d].name,
                 env.ll_sb[d].n_verdicts[LLV_BAD]
                 ));
      if (env.ll_sb[d].n_replayed_committed == 0)
        tb_error($sformatf("%s: no LL message from a replayed flit committed", env.ll_sb[d].name));
    end
    check_no_fresh_aborts("ll_in_replayed_flit");
  endtask

  task reset_a_mid_traffic();
    kd_apb_req id_rd;
    kd_axi_req first_w;
    kd_axi_req first_r;
    int n;
    setup(0);
    env.bring_up(0, 0);
    traffic(1, 1, 1, 0);
    env.cycles(4000);

    env.disrupt_bulk(1);
    env.rst_hold[0] = 1;
    env.local_reset(0);
    env.cycles(20);

    // an APB read and an AXI write and read in the first cycle out of reset
    id_rd = new();
    id_rd.addr = REG_ID;
    env.apb[0].q.push_back(id_rd);
    env.mgr[0].aw_gap_pct = 0;
    env.mgr[0].ar_gap_pct = 0;
    env.rst_hold[0] = 0;
    env.cycles(1);
    first_w = env.mgr[0].aw_cur;
    first_r = env.mgr[0].ar_cur;
    if (first_w == null || first_r == null)
      tb_error("AXI requests not presented in the first cycle");
    n = 0;
    while (!id_rd.done && n < 100) begin
      env.cycles(1);
      n++;
    end
    if (!id_rd.done || id_rd.rdata != ID_VALUE || id_rd.slverr)
      tb_error($sformatf(
               "APB read of ID after reset: done %0d data %08h PSLVERR %0d",
               id_rd.done,
               id_rd.rdata,
               id_rd.slverr
               ));
    else
      tb_note($sformatf("APB read after reset took %0d cycles", id_rd.t_done - id_rd.t_start + 1));
    n = 0;
    while (first_w != null && first_r != null && !(first_w.responded && first_r.responded) &&
           n < 3000) begin
      env.cycles(1);
      n++;
    end
    if (first_w != null && (!first_w.responded || first_w.resp_got != RESP_SLVERR))
      tb_error($sformatf(
               "first write after reset: responded %0d resp %0d, expected SLVERR",
               first_w.responded,
               first_w.resp_got
               ));
    if (first_r != null && (!first_r.responded || first_r.resp_got != RESP_SLVERR))
      tb_error($sformatf(
               "first read after reset: responded %0d resp %0d, expected SLVERR",
               first_r.responded,
               first_r.resp_got
               ));
    env.mgr[0].aw_gap_pct = 10;
    env.mgr[0].ar_gap_pct = 10;

    // bring the link back from A
    env.apb[0].write(REG_MODE_REQ, 0);
    env.apb[0].write(REG_CTRL, 1);
    env.wait_link(60000, "after reset of A");
    env.cycles(300);
    env.disrupt_bulk(0);
    env.cycles(4000);
    finish_traffic(0, 0, 0);
    if (env.link_drops[1] == 0) tb_error("B never took the link down after A's reset");
  endtask

  task link_down_up();
    bit [31:0] v[2];
    int n;
    setup(0);
    env.bring_up(0, 0);
    traffic(1, 1, 1, 0);
    env.lls[0].rate_pct = 30;
    env.lls[1].rate_pct = 30;
    env.cycles(4000);

    env.disrupt_bulk(1);
    env.apb[0].write(REG_CTRL, 0);
    n = 0;
    while ((env.vif[0].link_up || env.vif[1].link_up) && n < 20000) begin
      env.cycles(1);
      n++;
    end
    if (env.vif[0].link_up || env.vif[1].link_up)
      tb_error("link still up after LINK_EN was cleared");
    else tb_note($sformatf("link down on both sides after %0d cycles", n));
    env.cycles(3000);
    read_both(REG_CNT_STREAM_DROP, v);
    if (v[0] == 0 && env.src[0].en)
      tb_error("CNT_STREAM_DROP of A is 0 with input offered while the link was down");
    read_both(REG_CNT_LL_FLUSH, v);
    $display("CNT_LL_FLUSH A %0d B %0d", v[0], v[1]);

    env.apb[0].write(REG_CTRL, 1);
    env.wait_link(60000, "after LINK_EN set again");
    env.cycles(300);
    env.disrupt_bulk(0);
    env.cycles(4000);
    finish_traffic(0, 0, 0);
    for (int i = 0; i < 2; i++) begin
      if (env.mgr[i].n_slverr_b + env.mgr[i].n_slverr_r == 0)
        tb_error($sformatf("no SLVERR at %s across the link-down", env.side_name[i]));
      $display("%s: %0d cut packets, %0d aborted LL verdicts", env.side_name[i], env.sink[i].n_cut,
               env.ll_sb[1-i].n_verdicts[LLV_ABORTED]);
    end
  endtask

  task spare_repair();
    bit [31:0] ls;
    int k;
    int n;
    setup(0);
    env.bring_up(2, 0);
    env.apb_write_both(REG_REPAIR_THRESH, 100);
    traffic(1, 1, 1, 1);
    env.cycles(3000);
    k = rng.below(16);
    tb_note($sformatf("transmit lane %0d of A sticks", k));
    env.ll_force_relax[0] = 1;
    env.lane[0].gap_track = 1;
    env.lane[0].stuck_value = rng.word();
    env.lane[0].stuck_lane = k;
    n = 0;
    ls = 0;
    while (!(ls[24] || ls[29]) && n < 40000) begin
      env.cycles(100);
      n += 100;
      env.apb[1].read(REG_LANE_STATUS, ls);
    end
    if (!(ls[24] || ls[29])) begin
      tb_error($sformatf("no spare in use after %0d cycles (LANE_STATUS %08h)", n, ls));
    end else begin
      tb_note($sformatf("spare in use after %0d cycles, LANE_STATUS %08h", n, ls));
      if (!((ls[24] && int'(ls[23:20]) == k) || (ls[29] && int'(ls[28:25]) == k)))
        tb_error($sformatf("LANE_STATUS %08h does not map logical lane %0d to a spare", ls, k));
    end
    env.lane[0].ignore_lane = k;
    env.cycles(500);
    env.ll_force_relax[0] = 0;
    env.cycles(4000);
    $display("longest gap between payload flits during the repair: %0d cycles",
             env.lane[0].max_payload_gap);
    if (env.lane[0].max_payload_gap > 64)
      tb_error($sformatf(
               "payload stopped for %0d cycles during the repair", env.lane[0].max_payload_gap));
    finish_traffic(0, 0, 0);
    expect_no_replays("spare_repair");
  endtask

  task mode_switch_replay();
    int steps[4][3];
    steps = '{'{1, 0, 0}, '{2, 0, 1}, '{1, 1, 0}, '{0, 0, 1}};
    setup(32);
    env.bring_up(2, 0);
    traffic(1, 1, 1, 1);
    env.lls[0].rate_pct = 10;
    env.lls[1].rate_pct = 10;
    env.cycles(2000);
    foreach (steps[k]) begin
      env.lane[0].uncorr_ppm = 40000;
      env.lane[1].uncorr_ppm = 40000;
      env.set_errors(1);
      env.cycles(500);
      request_switch(steps[k][2], steps[k][0], steps[k][1]);
      wait_switch(steps[k][0], steps[k][1], 40000);
      env.set_errors(0);
      env.check_modes(steps[k][0], steps[k][1], "mode_switch_replay");
      env.cycles(1500);
    end
    finish_traffic(0, 0, 0);
    for (int d = 0; d < 2; d++)
      if (env.lane[d].n_replays == 0) tb_error($sformatf("%s: no replay seen", env.lane[d].name));
  endtask

  // LINK-DOWN, RESET AND RESTART
  function void set_ll_rate(int pct);
    env.lls[0].rate_pct = pct;
    env.lls[1].rate_pct = pct;
  endfunction

  // Traffic taken after link-up must flow again: both sinks and both managers make progress
  task check_resumed(string what, int n);
    int unsigned pkts[2];
    int unsigned done[2];
    for (int i = 0; i < 2; i++) begin
      pkts[i] = env.sink[i].n_pkts;
      done[i] = env.mgr[i].n_b + env.mgr[i].n_r;
    end
    env.cycles(n);
    for (int i = 0; i < 2; i++) begin
      if (env.src[1-i].en && env.sink[i].n_pkts == pkts[i])
        tb_error($sformatf(
                 "%s: no stream packet reached %s in %0d cycles", what, env.side_name[i], n));
      if (env.mgr[i].wr_en && env.mgr[i].n_b + env.mgr[i].n_r == done[i])
        tb_error($sformatf("%s: no AXI response at %s in %0d cycles", what, env.side_name[i], n));
    end
  endtask

  task wait_down(int i, int timeout, string what);
    int n;
    n = 0;
    while (env.n_downs[i] == 0 && n < timeout) begin
      env.cycles(1);
      n++;
    end
    if (env.n_downs[i] == 0)
      tb_error($sformatf("%s: no link-down at %s within %0d cycles", what, env.side_name[i], timeout
               ));
  endtask

  task report_down_outcome();
    bit [31:0] v[2];
    read_both(REG_CNT_LL_FLUSH, v);
    for (int i = 0; i < 2; i++)
      $display(
          "%s: %0d AXI requests ended across a link-down (%0d SLVERR B, %0d SLVERR R beats), %0d cut packets received, %0d aborted LL verdicts received, CNT_LL_FLUSH %0d",
          env.side_name[i],
          env.mgr[i].n_cut_done,
          env.mgr[i].n_slverr_b,
          env.mgr[i].n_slverr_r,
          env.sink[i].n_cut,
          env.ll_sb[1-i].n_verdicts[LLV_ABORTED],
          v[i]
      );
  endtask

  // Adapter B alone is reset under saturated traffic; A must see the restart and take the link down
  task peer_restart();
    longint unsigned t_reset;
    longint unsigned t_enable;
    longint unsigned t_left_up;
    int bound;
    int detect;
    setup(32);
    env.bring_up(1, 0);
    env.track_link_down();
    traffic(1, 1, 1, 1);
    set_ll_rate(30);
    env.cycles(4000);

    tb_note("reset of B alone");
    t_reset = tb_cycle;
    env.reset_side(1);
    env.cycles(20);
    env.rst_hold[1] = 0;
    env.apb[1].write(REG_MODE_REQ, 32'h1);
    env.apb[1].write(REG_CTRL, 32'h1);
    t_enable = tb_cycle;

    // the peer's PARAM is sent at once and again every 512 cycles
    bound = 512 + env.lane[1].sb_dly + 64;
    t_left_up = 0;
    for (int n = 0; n < 40000 && env.n_downs[0] == 0; n++) begin
      if (t_left_up == 0 && !env.vif[0].link_up) t_left_up = tb_cycle;
      env.cycles(1);
    end
    if (env.n_downs[0] == 0) begin
      tb_error("A never took the link down after the restart of B");
      env.status();
      return;
    end
    detect = int'(env.down_at[0] - t_enable);
    $display(
        "A left the up state %0d cycles after the reset of B and took the link down %0d cycles after it",
        (t_left_up == 0) ? -1 : int'(t_left_up - t_reset), int'(env.down_at[0] - t_reset));
    $display(
        "RESULT peer_restart_detect %0d cycles after LINK_EN of B, no bound stated, derived bound %0d",
        detect, bound);
    if (detect > bound)
      tb_error($sformatf(
               "A took the link down %0d cycles after B was enabled again, derived bound %0d",
               detect,
               bound
               ));

    env.wait_link(60000, "after the restart of B");
    env.rearm_link_down(0);
    env.rearm_link_down(1);
    check_resumed("after the restart of B", 4000);
    finish_traffic(0, 0, 0);
    report_down_outcome();
    if (env.mgr[0].n_cut_done == 0) tb_error("no request of A was outstanding at the link-down");
  endtask

  // Firmware clears LINK_EN on one side under saturated traffic, then sets it again
  task link_disable(int side);
    bit [31:0] v[2];
    longint unsigned t_write;
    int peer;
    int own;
    int far_delay;
    int far_bound;
    peer = 1 - side;
    setup(0);
    env.bring_up(side == 0 ? 0 : 2, 0);
    env.track_link_down();
    traffic(1, 1, 1, 1);
    set_ll_rate(30);
    env.cycles(4000);

    tb_note($sformatf("LINK_EN of %s cleared", env.side_name[side]));
    env.apb[side].write(REG_CTRL, 32'h0);
    t_write = tb_cycle;
    wait_down(side, 2000, "LINK_EN cleared");
    wait_down(peer, 4000, "DOWN from the peer");
    if (env.n_downs[side] == 0 || env.n_downs[peer] == 0) begin
      env.status();
      return;
    end
    // one DOWN message over the sideband, with room for a message already being sent
    far_bound = env.lane[side].sb_dly + 64;
    own = int'(env.down_at[side]) - int'(t_write);
    far_delay = int'(env.down_at[peer]) - int'(env.down_at[side]);
    $display(
        "RESULT %s_down %0d cycles at %s after the write, %0d more at %s, no bound stated, derived bound %0d and %0d",
        side ? "link_disable_b" : "link_disable_a", own, env.side_name[side], far_delay,
        env.side_name[peer], 64, far_bound);
    if (own > 64)
      tb_error(
          $sformatf(
          "%s took the link down %0d cycles after LINK_EN was cleared", env.side_name[side], own));
    if (far_delay > far_bound)
      tb_error($sformatf(
               "%s took the link down %0d cycles after %s, derived bound %0d",
               env.side_name[peer],
               far_delay,
               env.side_name[side],
               far_bound
               ));

    env.cycles(3000);
    read_both(REG_CNT_STREAM_DROP, v);
    for (int i = 0; i < 2; i++)
      if (v[i] == 0)
        tb_error($sformatf(
                 "CNT_STREAM_DROP of %s is 0 with input offered while the link was down",
                 env.side_name[i]
                 ));
    for (int i = 0; i < 2; i++)
      if (env.vif[i].link_up)
        tb_error($sformatf(
                 "link up at %s with LINK_EN of %s clear", env.side_name[i], env.side_name[side]));

    env.apb[side].write(REG_CTRL, 32'h1);
    env.wait_link(60000, "after LINK_EN set again");
    env.rearm_link_down(0);
    env.rearm_link_down(1);
    check_resumed("after LINK_EN set again", 4000);
    finish_traffic(0, 0, 0);
    report_down_outcome();
    for (int i = 0; i < 2; i++)
      if (env.mgr[i].n_cut_done == 0)
        tb_error($sformatf("no request of %s ended across the link-down", env.side_name[i]));
  endtask

  // What is presented on every input port in the first cycle after the reset of side i ends
  kd_apb_req first_apb;
  kd_axi_req first_w;
  kd_axi_req first_r;
  kd_pkt first_pkt;
  kd_ll_msg first_ll;
  longint unsigned first_cycle;

  function void first_arm(int i);
    first_apb = new();
    first_apb.addr = REG_ID;
    env.apb[i].q.push_front(first_apb);
    env.mgr[i].aw_gap_pct = 0;
    env.mgr[i].ar_gap_pct = 0;
    env.mgr[i].w_gap_pct = 0;
    env.src[i].pkt_gap_pct = 0;
    env.src[i].gap_pct = 0;
    env.lls[i].rate_pct = 100;
  endfunction

  // Called one cycle after the reset of side i was released
  function void first_capture(int i);
    first_cycle = tb_cycle - 1;
    first_w = env.mgr[i].aw_cur;
    first_r = env.mgr[i].ar_cur;
    first_pkt = env.src[i].cur;
    first_ll = env.lls[i].cur;
    if (first_w == null || !env.vif[i].s_awvalid || first_r == null || !env.vif[i].s_arvalid ||
        first_pkt == null || !env.vif[i].s_tvalid || first_ll == null || !env.vif[i].ll_valid ||
        !env.vif[i].psel)
      tb_error($sformatf(
               "%s: an input port was idle in the first cycle after reset", env.side_name[i]));
  endfunction

  // APB completes normally, AXI gets SLVERR, the stream packet is dropped and counted, and the LL
  // message waits for link-up
  task first_outcome(int i);
    bit [31:0] v;
    int n;
    n = 0;
    while (!first_apb.done && n < 100) begin
      env.cycles(1);
      n++;
    end
    if (!first_apb.done || first_apb.rdata != ID_VALUE || first_apb.slverr)
      tb_error($sformatf(
               "%s: APB read of ID in the first cycle after reset: done %0d data %08h PSLVERR %0d",
               env.side_name[i],
               first_apb.done,
               first_apb.rdata,
               first_apb.slverr
               ));
    else
      $display(
          "%s: APB read of ID presented in the first cycle after reset, done %0d cycles later",
          env.side_name[i],
          first_apb.t_done - first_cycle
      );
    n = 0;
    while (!(first_w.responded && first_r.responded) && n < 3000) begin
      env.cycles(1);
      n++;
    end
    if (!first_w.responded || first_w.resp_got != RESP_SLVERR)
      tb_error($sformatf(
               "%s: write presented in the first cycle after reset: answered %0d resp %0d, expected SLVERR",
               env.side_name[i],
               first_w.responded,
               first_w.resp_got
               ));
    if (!first_r.responded || first_r.resp_got != RESP_SLVERR || first_r.r_got != int'(first_r.len) + 1)
      tb_error($sformatf(
               "%s: read presented in the first cycle after reset: answered %0d resp %0d with %0d of %0d beats, expected SLVERR",
               env.side_name[i],
               first_r.responded,
               first_r.resp_got,
               first_r.r_got,
               int'(first_r.len) + 1
               ));
    $display("%s: AW accepted %0d and AR %0d cycles after the first cycle out of reset",
             env.side_name[i], first_w.t_issue - first_cycle, first_r.t_issue - first_cycle);
    n = 0;
    while (env.src[i].cur == first_pkt && n < 3000) begin
      env.cycles(1);
      n++;
    end
    if (env.src[i].cur == first_pkt || !first_pkt.dropped)
      tb_error($sformatf(
               "%s: stream packet presented in the first cycle after reset was not taken and dropped",
               env.side_name[i]
               ));
    env.apb[i].read(REG_CNT_STREAM_DROP, v);
    if (v == 0) tb_error($sformatf("%s: CNT_STREAM_DROP is 0 after reset", env.side_name[i]));
    if (first_ll.t_acc != 0)
      tb_error($sformatf("%s: LL message taken before link-up", env.side_name[i]));
  endtask

  // The LL message offered since reset is taken after link-up and delivered
  task first_ll_check(int i);
    int n;
    n = 0;
    while (!first_ll.placed && n < 2000) begin
      env.cycles(1);
      n++;
    end
    if (!first_ll.placed)
      tb_error($sformatf("%s: LL message offered since reset was never sent", env.side_name[i]));
    else if (first_ll.t_acc + UP_EDGE < env.up_at[i])
      tb_error($sformatf(
               "%s: LL message taken @%0d before link-up @%0d",
               env.side_name[i],
               first_ll.t_acc,
               env.up_at[i]
               ));
  endtask

  task reset_first_access();
    env.commit_channel();

    // both adapters out of reset together
    tb_note("reset of both");
    for (int i = 0; i < 2; i++) begin
      env.rst_hold[i] = 1;
      env.local_reset(i);
      env.is_down[i] = 1;
      env.from_reset[i] = 1;
    end
    traffic(1, 1, 1, 1);
    env.cycles(20);
    first_arm(0);
    first_arm(1);
    env.rst_hold[0] = 0;
    env.rst_hold[1] = 0;
    env.cycles(1);
    first_capture(0);
    first_outcome(0);
    traffic(1, 1, 1, 1);
    set_ll_rate(20);
    env.bring_up(0, 0);
    env.track_link_down();
    first_ll_check(0);
    env.cycles(3000);

    // each adapter alone, under traffic
    for (int i = 0; i < 2; i++) begin
      tb_note($sformatf("reset of %s alone", env.side_name[i]));
      env.reset_side(i);
      env.cycles(20);
      first_arm(i);
      env.rst_hold[i] = 0;
      env.cycles(1);
      first_capture(i);
      first_outcome(i);
      traffic(1, 1, 1, 1);
      set_ll_rate(20);
      env.apb[i].write(REG_MODE_REQ, 32'h0);
      env.apb[i].write(REG_CTRL, 32'h1);
      wait_down(1 - i, 4000, $sformatf("restart of %s", env.side_name[i]));
      env.wait_link(60000, $sformatf("after the reset of %s", env.side_name[i]));
      env.rearm_link_down(0);
      env.rearm_link_down(1);
      first_ll_check(i);
      check_resumed($sformatf("after the reset of %s", env.side_name[i]), 3000);
    end
    finish_traffic(0, 0, 0);
    report_down_outcome();
  endtask

  // The subordinate takes an AW, or an AR, in every cycle one is offered below the limit of 32
  // outstanding, and the W beat of each write in the cycle after its AW
  task axi_single_beat();
    real wr;
    real rd;
    real w;
    longint unsigned offered;
    longint unsigned taken;
    setup(0);
    env.bring_up(0, 0);
    traffic(1, 0, 0, 1);
    for (int i = 0; i < 2; i++) begin
      env.mgr[i].single_beat = 1;
      env.mgr[i].rd_en = 0;
    end
    env.cycles(2000);
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 2; i++) env.mgr[i].win_on = 1;
      env.cycles(6000);
      for (int i = 0; i < 2; i++) env.mgr[i].win_on = 0;
      // the W beat of an AW taken in the last cycle of the window is counted in the next cycle
      env.cycles(1);
      offered = 0;
      taken   = 0;
      for (int i = 0; i < 2; i++) begin
        offered += (k == 0) ? env.mgr[i].win_aw_offered : env.mgr[i].win_ar_offered;
        taken += (k == 0) ? env.mgr[i].win_aw_taken : env.mgr[i].win_ar_taken;
      end
      if (k == 0) begin
        w = 0.0;
        for (int i = 0; i < 2; i++) w += real'(env.mgr[i].win_w_taken);
        wr = (offered == 0) ? 0.0 : real'(taken) / real'(offered);
        // each write has one W beat, so fewer W than AW handshakes also slow the writes
        if (offered > 0 && w / real'(offered) < wr) wr = w / real'(offered);
        $display("single-beat writes: %0d AW offered, %0d taken, %0.0f W beats taken", offered,
                 taken, w);
        for (int i = 0; i < 2; i++) begin
          env.mgr[i].wr_en = 0;
          env.mgr[i].rd_en = 1;
        end
        env.cycles(1500);
      end else begin
        rd = (offered == 0) ? 0.0 : real'(taken) / real'(offered);
        $display("single-beat reads: %0d AR offered, %0d taken", offered, taken);
      end
    end
    finish_traffic(0, 0, 0);
    $display("RESULT axi_single_beat_write %0.2f per offered cycle target 1.00", wr);
    $display("RESULT axi_single_beat_read %0.2f per offered cycle target 1.00", rd);
    if (wr < 1.0)
      tb_error($sformatf("single-beat writes taken in %0.2f of the cycles offered", wr));
    if (rd < 1.0) tb_error($sformatf("single-beat reads taken in %0.2f of the cycles offered", rd));
  endtask

  // Every lane from A to B slips by one cycle under traffic; the link must retrain with nothing lost
  task align_lost(int fec);
    bit [31:0] retrains[2];
    bit [31:0] v[2];
    longint unsigned t_slip;
    longint unsigned t_left;
    int detect_bound;
    int n;
    setup(0);
    env.bring_up(fec, 0);
    env.track_link_down();
    traffic(1, 1, 1, 1);
    set_ll_rate(20);
    env.cycles(3000);
    read_both(REG_CNT_RETRAIN, retrains);

    // a misaligned receiver makes copies from the wrong bytes, which the lane model cannot predict
    env.ll_force_relax[0] = 1;
    env.lane[0].slip = 1;
    env.ll_sb[0].chan_delay = env.lane[0].chan_delay();
    t_slip = tb_cycle;
    tb_note("lanes A>B slip by one cycle");

    // FEC on: 8 uncorrectable statuses, with 40 cycles for the decoder. FEC off: 256 flits that fail
    // their CRC, with 44 cycles for the decoder and the CRC.
    detect_bound = (fec == 0) ? 256 * 4 + 44 + 64 : 8 * 4 + 40 + 64;
    n = 0;
    while (env.vif[0].link_up && env.vif[1].link_up && n < detect_bound + 20000) begin
      env.cycles(1);
      n++;
    end
    t_left = tb_cycle;
    if (env.vif[0].link_up && env.vif[1].link_up) begin
      tb_error($sformatf("link still up %0d cycles after the slip", n));
      return;
    end
    n = 0;
    while (!(env.vif[0].link_up && env.vif[1].link_up) && n < 16384 + 2000) begin
      env.cycles(1);
      n++;
    end
    $display("RESULT align_lost_fec%0d_detect %0d cycles bound %0d", fec_t(fec) * 2,
             int'(t_left - t_slip), detect_bound);
    $display("RESULT align_lost_fec%0d_retrain %0d cycles bound 16384", fec_t(fec) * 2, n);
    if (int'(t_left - t_slip) > detect_bound)
      tb_error($sformatf(
               "retrain started %0d cycles after the slip, bound %0d", t_left - t_slip, detect_bound
               ));
    if (!(env.vif[0].link_up && env.vif[1].link_up)) begin
      tb_error($sformatf("link not up again %0d cycles after the retrain started", n));
      env.status();
      return;
    end
    if (n > 16384) tb_error($sformatf("retrain took %0d cycles, bound 16384", n));
    env.cycles(500);
    env.ll_force_relax[0] = 0;
    check_resumed("after the retrain", 3000);
    finish_traffic(0, 0, 0);
    read_both(REG_CNT_RETRAIN, v);
    if (v[0] == retrains[0] && v[1] == retrains[1])
      tb_error("CNT_RETRAIN did not move on either side");
    for (int i = 0; i < 2; i++)
      if (env.n_downs[i] != 0)
        tb_error($sformatf("%s took the link down instead of retraining", env.side_name[i]));
  endtask
  `include "tb_tests_signoff.svh"
  `include "tb_tests_replay.svh"
  `include "tb_tests_ll.svh"
  `include "tb_tests_drain.svh"
  `include "tb_tests_storm.svh"
  `include "tb_tests_corner.svh"
  `include "tb_tests_aimed.svh"
  `include "tb_tests_window.svh"
  `include "tb_tests_ll_final.svh"
  `include "tb_tests_x8full.svh"
  `include "tb_tests_retrain_ll.svh"
  `include "tb_tests_fc_review.svh"
  `include "tb_tests_bringup.svh"
  `include "tb_tests_bringup_late.svh"
endclass
