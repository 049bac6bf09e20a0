// LL LATENCY BEHIND FINAL COPIES
task run_ll_final(string name, output bit found);
  found = 1;
  case (name)
    "ll_final_latency": ll_final_latency(0, 2);
    "ll_final_latency_x8": ll_final_latency(1, 2);
    "ll_final_latency_x8_p8": ll_final_latency(1, 1);
    default: found = 0;
  endcase
endtask

// FINAL COPIES AT THE PINS
bit final_watch;
bit [1:0] final_end_at[longint unsigned];  // sides whose final copy ends in that cycle

task final_watch_pins();
  while (final_watch) begin
    @(negedge env.vif[0].clk);
    for (int i = 0; i < 2; i++) begin
      if (!(env.vif[i].rst_n && env.vif[i].llo_valid && env.vif[i].llo_final && env.vif[i].llo_last))
        continue;
      if (final_end_at.exists(tb_cycle)) final_end_at[tb_cycle][i] = 1'b1;
      else final_end_at[tb_cycle] = 2'(1 << i);
    end
  end
endtask

// A final copy at side ends in one of the two cycles before t
function bit after_final(int side, longint unsigned t);
  for (longint unsigned k = t - 2; k < t; k++)
    if (final_end_at.exists(k) && final_end_at[k][side]) return 1;
  return 0;
endfunction

function string message_str(kd_ll_msg m, int side, int delay, int lat);
  string where;
  string behind;
  where = "in beat 0";
  if (m.pos == 2) where = "in the window";
  behind = "";
  if (after_final(side, m.t_copy)) behind = ", behind a final copy";
  return $sformatf("LL tag %0d %s accepted @%0d, copy @%0d, latest lane %0d cycles: %0d cycles%s", m.tag,
                   where, m.t_acc, m.t_copy, delay, lat, behind);
endfunction

// The channel delay taken out is PHY_DLY plus the skew of the latest good lane. The receiver deskews
// every good lane to the latest one, so idle spares and the lanes unused at x8 count as well.
function int latest_lane_delay(int d);
  int latest;
  latest = 0;
  for (int l = 0; l < 18; l++) begin
    if (l == env.lane[d].stuck_lane || l == env.lane[d].ignore_lane) continue;
    if (env.lane[d].skew[l] > latest) latest = env.lane[d].skew[l];
  end
  return env.lane[d].phy_dly + latest;
endfunction

// Corrections in bytes 0 to 63 poison beat 0 copies, so the receivers owe final copies while new
// speculative copies arrive behind them
task ll_final_latency(bit x8, int fec);
  string name;
  int rx;
  int delay[2];
  int lat;
  int worst;
  int worst_after;
  int unsigned n_over;
  int unsigned n_after[2];
  int unsigned n_measured[2];
  int unsigned n_no_copy[2];
  int n;
  bit after;
  kd_hist hist;
  kd_hist hist_after;
  kd_ll_msg m;
  kd_ll_msg worst_msg;
  int worst_dir;
  kd_ll_sb sb;

  name = x8 ? ((fec == 1) ? "ll_final_latency_x8_p8" : "ll_final_latency_x8") : "ll_final_latency";
  for (int d = 0; d < 2; d++) env.lane[d].set_skew(3);
  setup(0);
  env.bring_up(fec, x8);
  env.track_link_down();
  for (int d = 0; d < 2; d++) env.ll_sb[d].keep_placed = 1;
  traffic(1, 1, 1, 1);
  set_ll_rate(15);
  symbol_errors(500, 1, fec_t(fec));
  for (int d = 0; d < 2; d++) env.lane[d].low_permille = 500;
  final_watch = 1;
  fork
    final_watch_pins();
  join_none
  env.set_errors(1);
  env.cycles(20000);
  finish_traffic(1, 1, 0);
  final_watch = 0;
  expect_no_replays(name);

  // LATENCY OF EVERY MESSAGE
  hist = new({name, " LL latency, latest good lane excluded"});
  hist_after = new({name, " LL latency of copies within two cycles of a final copy"});
  worst = -1000;
  worst_after = 0;
  worst_dir = 0;
  worst_msg = null;
  n_over = 0;
  for (int d = 0; d < 2; d++) begin
    rx = 1 - d;
    delay[d] = latest_lane_delay(d);
    n_after[d] = 0;
    n_measured[d] = 0;
    n_no_copy[d] = 0;
    foreach (env.ll_sb[d].placed_q[i]) begin
      m = env.ll_sb[d].placed_q[i];
      // a message whose raw beat did not qualify has no speculative copy
      if (m.t_copy == 0) begin
        n_no_copy[d]++;
        continue;
      end
      lat = int'(m.t_copy - m.t_acc) - delay[d];
      after = after_final(rx, m.t_copy);
      hist.add(lat);
      n_measured[d]++;
      if (after) begin
        hist_after.add(lat);
        n_after[d]++;
        if (lat > worst_after) worst_after = lat;
      end
      if (lat > worst) begin
        worst = lat;
        worst_msg = m;
        worst_dir = d;
      end
      if (lat > 14) begin
        n_over++;
        if (n_over <= 10)
          tb_error($sformatf("%s: %s, limit 14", env.ll_sb[d].name, message_str(m, rx, delay[d], lat)));
      end
    end
    $display("%s: latest good lane %0d cycles, %0d messages measured, %0d of them within two cycles of a final copy, %0d with no speculative copy",
             env.ll_sb[d].name, delay[d], n_measured[d], n_after[d], n_no_copy[d]);
    $display("%s: %0d flits with one symbol aimed at bytes 0 to 63", env.lane[d].name,
             env.lane[d].n_low_flits);
  end
  hist.print();
  hist_after.print();
  if (worst_msg != null)
    $display("worst: %s %s", env.ll_sb[worst_dir].name,
             message_str(worst_msg, 1 - worst_dir, delay[worst_dir], worst));
  $display("the scoreboard's own latency measure gives %0d cycles", worst_ll());
  $display("RESULT %s %0d cycles target 14", name, worst);
  $display("RESULT %s_after_final %0d cycles target 14 (%0d messages whose copy followed a final copy within two cycles)",
           name, worst_after, n_after[0] + n_after[1]);
  if (n_over > 0)
    tb_error($sformatf("%0d LL messages over 14 cycles, worst %0d", n_over, worst));
  if (hist.n == 0) tb_error("no LL latency samples");
  if (n_after[0] + n_after[1] == 0)
    tb_error("no speculative copy followed a final copy within two cycles");

  // VERDICTS AND DELIVERY
  for (int d = 0; d < 2; d++) begin
    rx = 1 - d;
    sb = env.ll_sb[d];
    n = sb.check_exactly_once();
    $display(
        "RESULT %s %s: %0d copies, %0d resolved by one verdict, %0d final copies, %0d hidden, %0d spurious, %0d not delivered exactly once",
        name, sb.name, env.llm[rx].n_spec_seen, env.llm[rx].n_key_checked, sb.n_final, sb.n_hidden,
        sb.n_spurious, n);
    if (env.llm[rx].n_spec_seen != env.llm[rx].n_key_checked)
      tb_error($sformatf("%s: %0d copies and %0d of them resolved by a verdict", sb.name,
                         env.llm[rx].n_spec_seen, env.llm[rx].n_key_checked));
    if (sb.n_commit_bad != 0)
      tb_error($sformatf("%s: %0d commits from flits that failed or were corrected in the copy's bytes",
                         sb.name, sb.n_commit_bad));
    if (sb.n_final == 0) tb_error($sformatf("%s: no final copy", sb.name));
  end
  check_no_fresh_aborts(name);
  for (int i = 0; i < 2; i++)
    if (env.n_downs[i] != 0) tb_error($sformatf("%s took the link down", env.side_name[i]));
endtask
