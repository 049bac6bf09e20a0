// LL WINDOW AT X8
// The abort swept over the x8 slot, LL latency through control slots, a held window message dropped by
// a failed retrain, and bulk goodput with the window; included in kd_tests
task run_window(string name, output bit found);
  found = 1;
  case (name)
    "retrain_phase_x8": retrain_phase_x8();
    "ll_control_slots": ll_control_slots(0);
    "ll_control_slots_x8": ll_control_slots(1);
    "ll_held_down_x8": ll_held_down_x8();
    "x8_window_goodput": x8_window_goodput();
    default: found = 0;
  endcase
endtask

// HELPERS

// A cycle with the given offset from the start of one of A's coming flits, at least lead cycles
// ahead. Flits leave A back to back while the link is up.
function longint unsigned a_slot_cycle(int slot, int offset, int lead);
  longint unsigned fs;
  fs = env.lane[0].last_fs;
  return fs + longint'(slot) * ((tb_cycle - fs + longint'(lead)) / longint'(slot) + 1) +
      longint'(offset);
endfunction

// The cycle in which A's o_link_up falls, and the start and header of the flit at A's pins then
task watch_a_drop(int timeout, output longint unsigned t_drop, output longint unsigned fs,
                  output bit [31:0] hdr);
  int n;
  t_drop = 0;
  n = 0;
  while (n < timeout) begin
    @(negedge env.vif[0].clk);
    if (!env.vif[0].link_up) begin
      t_drop = tb_cycle;
      fs = env.lane[0].last_fs;
      hdr = (env.lane[0].cur != null) ? env.lane[0].cur.clean_cyc[0][0] : 32'h0;
      return;
    end
    n++;
  end
endtask

// One LL message from A offered in cycle t_offer. Returns the message once it is accepted and the
// first cycle after that in which o_ll_ready is high again, up to the cycle in which o_link_up falls
// (0 when none).
task probe_one(longint unsigned t_offer, int timeout, output kd_ll_msg m,
               output longint unsigned t_acc, output longint unsigned t_rise);
  int unsigned sent;
  int n;
  m = null;
  t_acc = 0;
  t_rise = 0;
  while (tb_cycle + 1 < t_offer) @(negedge env.vif[0].clk);
  sent = env.ll_sb[0].n_sent;
  env.lls[0].rate_pct = 100;
  env.lls[0].limit = int'(env.lls[0].n_msgs) + 1;
  env.lls[0].en = 1;
  n = 0;
  while (env.ll_sb[0].n_sent == sent && n < timeout) begin
    @(negedge env.vif[0].clk);
    n++;
  end
  env.lls[0].en = 0;
  if (env.ll_sb[0].n_sent == sent) begin
    tb_error($sformatf("LL message offered @%0d not accepted within %0d cycles", t_offer, timeout));
    return;
  end
  m = env.ll_sb[0].sent_q[$];
  t_acc = m.t_acc;
  // A window message held by an abort shows only as o_ll_ready high in the cycle in which o_link_up
  // falls, so ready is read first
  n = 0;
  while (n < timeout) begin
    @(negedge env.vif[0].clk);
    if (env.vif[0].ll_ready) begin
      t_rise = tb_cycle;
      return;
    end
    if (!env.vif[0].link_up) return;
    n++;
  end
endtask

// ABORT SWEPT OVER THE X8 SLOT
// CTRL.RETRAIN of A is written with its access phase on each cycle of A's flit slot in turn, three
// times each, under saturated bulk traffic with LL. The ports do not show which packer cycle an
// offset reaches, so every offset is run; the phase is read back as the cycle of the slot at A's pins
// in which o_link_up falls.
task retrain_phase_x8();
  int rounds;
  int hits[8];
  int payload_hits[8];
  int phase;
  int missed;
  longint unsigned t_access;
  longint unsigned t_done;
  longint unsigned t_drop;
  longint unsigned fs;
  bit [31:0] hdr;
  bit [31:0] start_count[2];
  bit [31:0] v[2];
  string what;
  string line;
  rounds = 24;
  setup(0);
  env.bring_up(1, 1);
  env.track_link_down();
  traffic(1, 1, 1, 1);
  set_ll_rate(30);
  for (int i = 0; i < 2; i++) begin
    env.ll_sb[i].drops_are_retrains = 1;
    env.src[i].len_min = 256;
    env.src[i].len_max = 1024;
  end
  env.cycles(2000);
  read_both(REG_CNT_RETRAIN, start_count);
  foreach (hits[p]) begin
    hits[p] = 0;
    payload_hits[p] = 0;
  end
  for (int k = 0; k < rounds; k++) begin
    what = $sformatf("round %0d", k);
    t_access = a_slot_cycle(8, k % 8, 8);
    fork
      aimed_write(0, REG_CTRL, 32'h3, t_access, t_done);
      watch_a_drop(200, t_drop, fs, hdr);
    join
    if (t_drop == 0) begin
      tb_error($sformatf("%s: A's link still up 200 cycles after CTRL.RETRAIN", what));
      continue;
    end
    phase = int'((t_drop - fs) % 8);
    hits[phase]++;
    if (is_payload_type(int'(hdr[1:0]))) payload_hits[phase]++;
    tb_note($sformatf(
            "%s: access @%0d (offset %0d), o_link_up of A low @%0d, cycle %0d of a flit with header %08h",
            what,
            t_access,
            k % 8,
            t_drop,
            phase,
            hdr
            ));
    wait_retrained(what);
    env.cycles(rng.range(600, 1200));
  end
  check_resumed("after the last retrain", 3000);
  finish_traffic(0, 0, 0);
  read_both(REG_CNT_RETRAIN, v);
  line = "";
  missed = 0;
  foreach (hits[p]) begin
    line = {line, $sformatf(" %0d:%0d/%0d", p, hits[p], payload_hits[p])};
    if (hits[p] == 0) missed++;
  end
  $display("retrain_phase_x8: o_link_up of A fell in slot cycle:aborts/of them in a payload flit%s",
           line);
  $display("RESULT retrain_phase_x8 %0d retrains at 8 parity x8, %0d of 8 slot cycles hit", rounds,
           8 - missed);
  if (missed > 0) tb_error($sformatf("%0d cycles of the x8 slot were never hit by an abort", missed));
  for (int i = 0; i < 2; i++) begin
    if (v[i] - start_count[i] < 32'(rounds))
      tb_error($sformatf(
               "CNT_RETRAIN of %s moved by %0d in %0d rounds",
               env.side_name[i],
               v[i] - start_count[i],
               rounds
               ));
    if (env.n_downs[i] != 0)
      tb_error($sformatf("%s took the link down instead of retraining", env.side_name[i]));
  end
  check_no_fresh_aborts("retrain_phase_x8");
endtask

// LL LATENCY THROUGH CONTROL SLOTS
// Eight FEC switches under saturated bulk traffic with LL in 40% of the cycles. Every message is
// placed against the next control flit of its direction, so that those accepted in the slot before
// a control slot show up in their own rows.
task ll_control_slots(bit x8);
  int fecs[8];
  int slot;
  int near[24];
  int near_worst[24];
  int worst_near;
  int worst;
  int n_near_slot;
  int n_inserted;
  int gap;
  int k;
  int n_rode;
  int worst_rode;
  string name;
  kd_ll_msg m;
  name = x8 ? "ll_control_slots_x8" : "ll_control_slots";
  slot = x8 ? 8 : 4;
  fecs = '{1, 2, 0, 2, 1, 0, 1, 0};
  setup(0);
  env.bring_up(0, x8);
  traffic(1, 1, 1, 1);
  set_ll_rate(40);
  for (int d = 0; d < 2; d++) env.ll_sb[d].keep_placed = 1;
  env.cycles(1000);
  foreach (fecs[s]) begin
    request_switch(s % 2, fecs[s], x8);
    wait_switch(fecs[s], x8, 40000);
    env.check_modes(fecs[s], x8, name);
    env.cycles(rng.range(300, 800));
  end
  finish_traffic(0, 0, 0);

  foreach (near[i]) begin
    near[i] = 0;
    near_worst[i] = 0;
  end
  worst_near = 0;
  n_near_slot = 0;
  n_inserted = 0;
  n_rode = 0;
  worst_rode = 0;
  for (int d = 0; d < 2; d++) begin
    n_inserted += env.lane[d].n_ctrl_after_ll;
    k = 0;
    foreach (env.ll_sb[d].placed_q[i]) begin
      m = env.ll_sb[d].placed_q[i];
      if (m.lat < 0) continue;
      // a message in the flit just ahead of a control flit
      foreach (env.lane[d].ctrl_at[c])
        if (env.lane[d].ctrl_at[c] == m.t_tx + longint'(slot)) begin
          n_rode++;
          if (m.lat > worst_rode) worst_rode = m.lat;
        end
      while (k < env.lane[d].ctrl_at.size() && env.lane[d].ctrl_at[k] < m.t_acc) k++;
      if (k >= env.lane[d].ctrl_at.size()) continue;
      gap = int'(env.lane[d].ctrl_at[k] - m.t_acc);
      if (gap >= 24) continue;
      near[gap]++;
      if (m.lat > near_worst[gap]) near_worst[gap] = m.lat;
      if (m.lat > worst_near) worst_near = m.lat;
      if (gap >= 1 && gap <= 2 * slot) n_near_slot++;
    end
  end
  $display("%s: messages by cycles from acceptance to the next control flit at the pins", name);
  for (int i = 0; i < 24; i++)
    if (near[i] > 0) $display("  %2d cycles: %0d messages, worst latency %0d", i, near[i], near_worst[i]);
  for (int d = 0; d < 2; d++)
    $display("%s: %0d control flits, %0d of them right behind an idle flit with LL", env.lane[d].name,
             env.lane[d].ctrl_at.size(), env.lane[d].n_ctrl_after_ll);
  print_ll_hist();
  worst = worst_ll();
  $display("RESULT %s_near %0d cycles target 14 (%0d messages accepted within two slots of a control flit)",
           name, worst_near, n_near_slot);
  $display("RESULT %s_ahead %0d cycles target 14 (%0d messages in the flit just ahead of a control flit)",
           name, worst_rode, n_rode);
  $display("RESULT %s %0d cycles target 14", name, worst);
  if (worst > 14) tb_error($sformatf("LL latency %0d cycles exceeds 14", worst));
  if (n_near_slot == 0) tb_error("no LL message was accepted within two slots of a control flit");
  if (n_inserted == 0 || n_rode == 0)
    tb_error("no LL message rode the flit just ahead of a control flit");
  for (int d = 0; d < 2; d++)
    if (env.lane[d].switches.size() != 8)
      tb_error($sformatf(
               "%s: %0d switches seen, expected 8", env.lane[d].name, env.lane[d].switches.size()));
  check_no_fresh_aborts(name);
endtask

// HELD WINDOW MESSAGE AND A FAILED RETRAIN
// A single LL message from A is placed so that the window takes it, and CTRL.RETRAIN of A is aimed
// so that the abort stops its beat 2. The offsets come from the ports: first the cycle in which
// o_ll_ready rises again after a window took a message, then the write offset at which the message
// is taken, kept through a retrain and placed again after it. The last abort at that offset is made
// to fail (every lane reads zero, so no lane locks), so the retrain ends in a link-down.
function string probe_outcome(kd_ll_msg m, longint unsigned t_rise, longint unsigned t_drop);
  bit taken;
  taken = t_rise != 0 && t_rise <= t_drop;
  if (m.placed && m.t_tx < t_drop) return "sent";
  if (taken && m.placed) return "held";
  if (taken) return "lost";
  if (m.placed) return "waiting";
  return "gone";
endfunction

task ll_held_down_x8();
  int rise_at[8];
  int pos_at[8];
  int p_win;
  int d_rise;
  int j_held;
  int n_held;
  int fresh;
  int dropped;
  longint unsigned t_offer;
  longint unsigned t_acc;
  longint unsigned t_rise;
  longint unsigned t_access;
  longint unsigned t_done;
  longint unsigned t_drop;
  longint unsigned t_down;
  longint unsigned fs;
  bit [31:0] hdr;
  bit [31:0] f0[2];
  bit [31:0] f1[2];
  string outcome;
  kd_ll_msg m;
  kd_ll_msg held;
  setup(0);
  env.bring_up(0, 1);
  env.track_link_down();
  traffic(1, 1, 0, 1);
  env.ll_sb[0].drops_are_retrains = 1;
  env.cycles(2000);

  // which offsets of A's slot reach the window, and when o_ll_ready rises after it
  p_win = -1;
  for (int p = 0; p < 8; p++) begin
    t_offer = a_slot_cycle(8, p, 8);
    probe_one(t_offer, 64, m, t_acc, t_rise);
    env.cycles(200);
    if (m == null) continue;
    pos_at[p] = m.placed ? m.pos : -1;
    rise_at[p] = (t_rise == 0) ? -1 : int'(t_rise - t_offer);
    tb_note($sformatf(
            "offer at slot cycle %0d: accepted after %0d cycles, o_ll_ready high again after %0d, position %0d",
            p,
            t_acc - t_offer,
            rise_at[p],
            pos_at[p]
            ));
    if (p_win < 0 && pos_at[p] == 2 && t_acc == t_offer && rise_at[p] > 0) p_win = p;
  end
  if (p_win < 0) begin
    tb_error("no single LL message offered at x8 was placed in the window");
    return;
  end
  d_rise = rise_at[p_win];

  // the write offset against the rise at which the message is kept through a successful retrain
  j_held = -100;
  for (int j = -6; j <= 3; j++) begin
    t_offer = a_slot_cycle(8, p_win, 16);
    t_access = t_offer + longint'(d_rise + j);
    fork
      probe_one(t_offer, 64, m, t_acc, t_rise);
      aimed_write(0, REG_CTRL, 32'h3, t_access, t_done);
      watch_a_drop(200, t_drop, fs, hdr);
    join
    if (m == null || t_drop == 0) begin
      tb_error($sformatf("write offset %0d: no message or no retrain", j));
      break;
    end
    wait_retrained($sformatf("write offset %0d", j));
    env.cycles(1500);
    outcome = probe_outcome(m, t_rise, t_drop);
    tb_note($sformatf(
            "write offset %0d from the rise: accepted @%0d, access @%0d, o_ll_ready high @%0d, o_link_up low @%0d, placed %0d @%0d in position %0d: %s",
            j,
            t_acc,
            t_access,
            t_rise,
            t_drop,
            m.placed,
            m.t_tx,
            m.pos,
            outcome
            ));
    if (outcome == "held" && j_held == -100) j_held = j;
  end
  if (j_held == -100) begin
    tb_error("no write offset kept the window message through a retrain");
    return;
  end

  // the same abort, now into a retrain that cannot finish
  read_both(REG_CNT_LL_FLUSH, f0);
  t_offer = a_slot_cycle(8, p_win, 16);
  t_access = t_offer + longint'(d_rise + j_held);
  fork
    probe_one(t_offer, 64, held, t_acc, t_rise);
    aimed_write(0, REG_CTRL, 32'h3, t_access, t_done);
    watch_a_drop(200, t_drop, fs, hdr);
  join
  if (held == null || t_drop == 0) begin
    tb_error("the last abort did not come");
    return;
  end
  n_held = env.ll_sb[0].next_num;
  env.ll_sb[0].drops_are_retrains = 0;
  env.disrupt_bulk(1);
  env.cycles(env.lane[0].chan_delay() + 8);
  env.lane[0].lanes_off = 1;
  env.lane[1].lanes_off = 1;
  tb_note($sformatf("every lane reads zero from now on; the held message has number %0d", n_held));
  wait_down(0, 16384 + 4000, "failed retrain");
  wait_down(1, 4000, "failed retrain");
  t_down = env.down_at[0];
  env.lane[0].lanes_off = 0;
  env.lane[1].lanes_off = 0;
  $display("link-down interrupt of A %0d cycles after o_link_up fell", t_down - t_drop);
  if (t_down < t_drop + 16384)
    tb_error($sformatf(
             "link-down %0d cycles after the retrain started, before the 16,384-cycle limit",
             t_down - t_drop
             ));
  read_both(REG_CNT_LL_FLUSH, f1);
  outcome = (t_rise != 0 && t_rise <= t_drop) ? "taken by the window" : "not taken";
  $display("the last message was %s (o_ll_ready high @%0d, o_link_up low @%0d); CNT_LL_FLUSH A %0d to %0d, B %0d to %0d",
           outcome, t_rise, t_drop, f0[0], f1[0], f0[1], f1[1]);
  if (!(t_rise != 0 && t_rise <= t_drop)) tb_error("the last message was not taken by the window");
  if (held.placed) tb_error("the last message was placed before the link-down");
  if (f1[0] - f0[0] != 1)
    tb_error($sformatf("CNT_LL_FLUSH of A moved by %0d, one held message was dropped",
                       f1[0] - f0[0]));
  if (f1[1] != f0[1])
    tb_error($sformatf("CNT_LL_FLUSH of B moved by %0d with no LL message from B", f1[1] - f0[1]));

  // fresh messages after link-up reuse the numbers from 0, the held one among them
  env.wait_link(60000, "after the failed retrain");
  env.cycles(300);
  env.disrupt_bulk(0);
  env.ll_sb[0].keep_placed = 1;
  env.ll_sb[0].placed_q = {};
  env.lls[0].limit = -1;
  env.lls[0].rate_pct = 20;
  env.lls[0].en = 1;
  env.cycles(3000);
  finish_traffic(0, 0, 0);
  dropped = env.ll_sb[0].check_exactly_once();
  fresh = 0;
  foreach (env.ll_sb[0].placed_q[i])
    if (env.ll_sb[0].placed_q[i].num == n_held) begin
      fresh++;
      if (env.ll_sb[0].placed_q[i].delivered != 1)
        tb_error($sformatf(
                 "fresh message number %0d delivered %0d times",
                 n_held,
                 env.ll_sb[0].placed_q[i].delivered
                 ));
    end
  if (fresh == 0) tb_error($sformatf("no fresh message took number %0d after link-up", n_held));
  if (held.placed) tb_error("the held message was placed after the link-down");
  $display("RESULT ll_held_down_x8 held number %0d dropped, CNT_LL_FLUSH +%0d, %0d fresh message(s) with that number delivered once, %0d delivery errors",
           n_held, f1[0] - f0[0], fresh, dropped);
  check_no_fresh_aborts("ll_held_down_x8");
endtask

// X8 BULK GOODPUT WITH THE WINDOW
// Stream alone from A, 1,024-byte packets on four channels, 16 parity, no errors: x8 without LL, x8
// with LL from A in 5% and in every cycle, then x16 without LL. The specification states the cost of
// the window but no goodput target, so the figures are printed and not judged.
task x8_window_goodput();
  real rate[4];
  real words[4];
  real f_b0[4];
  real f_win[4];
  real predicted;
  int ll_pct[4];
  int width[4];
  int unsigned flits0;
  int unsigned ll0;
  int unsigned win0;
  int slot;
  ll_pct = '{0, 5, 100, 0};
  width = '{1, 1, 1, 0};
  setup(0);
  env.bring_up(2, 1);
  traffic(0, 1, 0, 1);
  env.src[1].en = 0;
  env.src[0].len_min = 1024;
  env.src[0].len_max = 1024;
  env.src[0].dest_mask = 4'hF;
  for (int k = 0; k < 4; k++) begin
    if (k == 3) begin
      env.lls[0].en = 0;
      request_switch(0, 2, 0);
      wait_switch(2, 0, 40000);
    end
    if (ll_pct[k] > 0) begin
      env.lls[0].rate_pct = ll_pct[k];
      env.lls[0].en = 1;
    end
    env.cycles(2000);
    flits0 = env.lane[0].n_flits;
    ll0 = env.lane[0].n_ll;
    win0 = env.lane[0].n_win;
    env.sink[1].window_start();
    env.cycles(12000);
    env.sink[1].window_stop();
    rate[k] = env.sink[1].window_rate();
    slot = width[k] ? 8 : 4;
    words[k] = rate[k] * real'(slot) / 4.0;
    f_b0[k] = real'(env.lane[0].n_ll - ll0) / real'(env.lane[0].n_flits - flits0);
    f_win[k] = real'(env.lane[0].n_win - win0) / real'(env.lane[0].n_flits - flits0);
    $display(
        "window %0d: x%0d 16 parity, LL %0d%%: %0.2f bytes per cycle, %0.2f data words per flit, LL in beat 0 of %0.3f and in the window of %0.3f of the flits",
        k, width[k] ? 8 : 16, ll_pct[k], rate[k], words[k], f_b0[k], f_win[k]);
  end
  finish_traffic(0, 0, 0);
  expect_no_replays("x8_window_goodput");
  $display("RESULT x8_window_goodput %0.2f %% of the x8 16-parity slot space (27 bytes per cycle, 103.68 Gb/s), no LL, no target",
           100.0 * rate[0] / 27.0);
  $display("RESULT x8_window_goodput_ll5 %0.2f %% with LL in 5%% of the cycles, no target",
           100.0 * rate[1] / 27.0);
  $display("RESULT x8_window_goodput_ll100 %0.2f %% with LL in every cycle, no target",
           100.0 * rate[2] / 27.0);
  $display("RESULT x8_window_goodput_x16 %0.2f %% of the x16 16-parity slot space (54 bytes per cycle), no LL, no target",
           100.0 * rate[3] / 54.0);
  // Stated cost: one segment header at word 32 per flit, 15 words for a message in beat 0 and 16
  // more for a message in the window
  $display("RESULT x8_window_cost %0.2f data words per flit below x16, stated 1 (segment header at word 32)",
           words[3] - words[0]);
  for (int k = 1; k < 3; k++) begin
    predicted = words[0] - 15.0 * f_b0[k] - 16.0 * f_win[k];
    $display("RESULT x8_window_cost_ll%0d %0.2f data words per flit measured, %0.2f from the stated cost",
             ll_pct[k], words[k], predicted);
  end
  for (int k = 0; k < 4; k++)
    if (rate[k] <= 0.0) tb_error($sformatf("no stream data in window %0d", k));
  if (f_win[2] == 0.0) tb_error("no window carried a message with LL in every cycle");
endtask
