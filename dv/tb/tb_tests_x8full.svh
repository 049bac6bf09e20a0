// X8 BULK BESIDE LL IN EVERY CYCLE
// Stream packets on four channels and LL messages in both directions at x8 from the first cycles after
// link-up, with no errors; included in kd_tests
task run_x8full(string name, output bit found);
  found = 1;
  case (name)
    "x8_ll_full_packets": x8_ll_packets(name, 0, 1, 100);
    "x8_ll_full_packets_p16": x8_ll_packets(name, 2, 1, 100);
    "x8_ll_random_packets": x8_ll_packets(name, 0, 0, 80);
    default: found = 0;
  endcase
endtask

localparam int X8FULL_CYCLES = 20000;
localparam int X8FULL_SB_DLY = 8;

// Full packets are 1,024 bytes (16 whole beats). Otherwise the source draws 1 to 2,048 bytes.
task x8_ll_packets(string name, int fec, bit full, int ll_pct);
  bit [31:0] v[2];
  int rx;
  int worst;
  int missed;
  kd_ll_sb sb;
  kd_stream_sb str;

  // CHANNEL
  // The lanes keep PHY_DLY with no skew, and the sideband is short
  for (int d = 0; d < 2; d++) begin
    env.lane[d].sb_dly = X8FULL_SB_DLY;
    env.lane[d].set_skew(0);
  end
  setup(0);
  env.bring_up(fec, 1);
  env.track_link_down();

  // TRAFFIC FROM LINK-UP
  for (int i = 0; i < 2; i++) begin
    env.src[i].dest_mask = 4'hF;
    env.src[i].len_min = full ? 1024 : 1;
    env.src[i].len_max = full ? 1024 : 2048;
    env.ll_sb[i].keep_placed = 1;
  end
  traffic(0, 1, 1, 1);
  set_ll_rate(ll_pct);
  env.cycles(X8FULL_CYCLES);
  finish_traffic(1, 1, 0);
  expect_no_replays(name);

  // BULK
  for (int d = 0; d < 2; d++) begin
    str = env.str_sb[d];
    $display("RESULT %s %s: %0d packets sent, %0d delivered whole, %0d cut, %0d lost", name,
             str.name, str.n_sent, str.n_ok, str.n_cut, str.n_lost);
    if (str.n_sent == 0) tb_error($sformatf("%s: no packet sent", str.name));
    if (str.n_ok != str.n_sent || str.n_cut != 0 || str.n_lost != 0 || str.n_dropped != 0)
      tb_error($sformatf(
               "%s: %0d packets sent and %0d delivered whole (%0d cut, %0d lost, %0d dropped)",
               str.name,
               str.n_sent,
               str.n_ok,
               str.n_cut,
               str.n_lost,
               str.n_dropped
               ));
  end

  // LL
  for (int d = 0; d < 2; d++) begin
    rx = 1 - d;
    sb = env.ll_sb[d];
    missed = sb.check_exactly_once();
    $display(
        "RESULT %s %s: %0d accepted, %0d placed (%0d in the window), %0d copies, %0d verdicts, %0d commits, %0d poisons, %0d not delivered exactly once",
        name, sb.name, sb.n_sent, sb.n_placed, env.lane[d].n_win, env.llm[rx].n_spec_seen,
        env.llm[rx].n_key_checked, sb.n_verdicts[LLV_COMMIT],
        sb.n_verdicts[LLV_CORRECTED] + sb.n_verdicts[LLV_BAD] + sb.n_verdicts[LLV_ABORTED], missed);
    if (sb.n_placed == 0) tb_error($sformatf("%s: no LL message placed", sb.name));
    if (env.lane[d].n_win == 0) tb_error($sformatf("%s: no LL message in the window", sb.name));
    if (sb.n_placed != sb.n_sent)
      tb_error($sformatf("%s: %0d messages accepted and %0d placed", sb.name, sb.n_sent, sb.n_placed
               ));
    if (env.llm[rx].n_spec_seen != env.llm[rx].n_key_checked)
      tb_error($sformatf(
               "%s: %0d copies and %0d of them resolved by a verdict",
               sb.name,
               env.llm[rx].n_spec_seen,
               env.llm[rx].n_key_checked
               ));
    // No errors are injected, so every placed message commits on its one copy
    if (sb.n_verdicts[LLV_COMMIT] != sb.n_placed || sb.n_committed != sb.n_placed)
      tb_error($sformatf(
               "%s: %0d messages placed, %0d commits, %0d delivered",
               sb.name,
               sb.n_placed,
               sb.n_verdicts[LLV_COMMIT],
               sb.n_committed
               ));
  end
  worst = worst_ll();
  $display("%s: worst LL latency %0d cycles", name, worst);
  check_no_fresh_aborts(name);

  // LINK
  read_both(REG_CNT_RETRAIN, v);
  for (int i = 0; i < 2; i++) begin
    if (v[i] != 0) tb_error($sformatf("CNT_RETRAIN of %s is %0d", env.side_name[i], v[i]));
    if (env.n_downs[i] != 0) tb_error($sformatf("%s took the link down", env.side_name[i]));
  end
endtask
