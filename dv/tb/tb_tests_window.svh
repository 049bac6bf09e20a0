// LL WINDOW AT X8
// The abort swept over the x8 slot, LL latency through control slots, a held window message dropped by
// a failed retrain, bulk goodput with the window and the final copy queue under stress; included in
// kd_tests
task run_window(string name, output bit found);
  found = 1;
  case (name)
    "retrain_phase_x8": retrain_phase_x8();
    "ll_control_slots": ll_control_slots(0);
    "ll_control_slots_x8": ll_control_slots(1);
    "ll_held_down_x8": ll_held_down_x8();
    "x8_window_goodput": x8_window_goodput();
    "ll_fc_stress": ll_fc_stress(0);
    "ll_fc_stress_x8": ll_fc_stress(1);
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
// offset reaches, so the phase of the abort is read back as the cycle of the slot at A's pins in
// which o_link_up falls. Phases that the planned rounds miss get extra rounds, aimed by the offset
// to phase shift seen so far.
localparam int PHASE_ROUNDS = 24;
localparam int PHASE_EXTRA = 16;

task phase_round(string what, int offset, output int phase, output bit payload);
  longint unsigned t_access;
  longint unsigned t_done;
  longint unsigned t_drop;
  longint unsigned fs;
  bit [31:0] hdr;
  phase = -1;
  payload = 0;
  t_access = a_slot_cycle(8, offset, 8);
  fork
    aimed_write(0, REG_CTRL, 32'h3, t_access, t_done);
    watch_a_drop(200, t_drop, fs, hdr);
  join
  if (t_drop == 0) begin
    tb_error($sformatf("%s: A's link still up 200 cycles after CTRL.RETRAIN", what));
    return;
  end
  phase = int'((t_drop - fs) % 8);
  payload = is_payload_type(int'(hdr[1:0]));
  tb_note($sformatf(
          "%s: access @%0d (offset %0d), o_link_up of A low @%0d, cycle %0d of a flit with header %08h",
          what,
          t_access,
          offset,
          t_drop,
          phase,
          hdr
          ));
  wait_retrained(what);
  env.cycles(rng.range(600, 1200));
endtask

task retrain_phase_x8();
  int hits[8];
  int payload_hits[8];
  int shift_seen[8];
  int phase;
  int shift;
  int missed;
  int planned_hit;
  int extra;
  int target;
  bit payload;
  bit [31:0] start_count[2];
  bit [31:0] v[2];
  string line;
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
    shift_seen[p] = 0;
  end
  for (int k = 0; k < PHASE_ROUNDS; k++) begin
    phase_round($sformatf("round %0d", k), k % 8, phase, payload);
    if (phase < 0) continue;
    hits[phase]++;
    if (payload) payload_hits[phase]++;
    shift_seen[(phase-k%8+8)%8]++;
  end
  planned_hit = 0;
  foreach (hits[p]) if (hits[p] > 0) planned_hit++;

  // a missed phase is aimed at with the shift seen most often
  extra = 0;
  missed = 8 - planned_hit;
  while (missed > 0 && extra < PHASE_EXTRA) begin
    shift = 0;
    foreach (shift_seen[s]) if (shift_seen[s] > shift_seen[shift]) shift = s;
    target = -1;
    foreach (hits[p]) if (target < 0 && hits[p] == 0) target = p;
    phase_round($sformatf("extra round %0d for cycle %0d", extra, target), (target - shift + 8) % 8,
                phase, payload);
    extra++;
    if (phase < 0) continue;
    hits[phase]++;
    if (payload) payload_hits[phase]++;
    shift_seen[(phase-(target-shift+8)%8+8)%8]++;
    missed = 0;
    foreach (hits[p]) if (hits[p] == 0) missed++;
  end

  check_resumed("after the last retrain", 3000);
  finish_traffic(0, 0, 0);
  read_both(REG_CNT_RETRAIN, v);
  line = "";
  foreach (hits[p]) line = {line, $sformatf(" %0d:%0d/%0d", p, hits[p], payload_hits[p])};
  $display("retrain_phase_x8: o_link_up of A fell in slot cycle:aborts/of them in a payload flit%s",
           line);
  line = "";
  foreach (shift_seen[s]) line = {line, $sformatf(" %0d:%0d", s, shift_seen[s])};
  $display("retrain_phase_x8: shift from write offset to slot cycle:rounds%s", line);
  $display("RESULT retrain_phase_x8 %0d retrains at 8 parity x8, %0d of 8 slot cycles hit by the %0d planned rounds, %0d of 8 after %0d extra",
           PHASE_ROUNDS + extra, planned_hit, PHASE_ROUNDS, 8 - missed, extra);
  if (missed > 0) tb_error($sformatf("%0d cycles of the x8 slot were never hit by an abort", missed));
  for (int i = 0; i < 2; i++) begin
    if (v[i] - start_count[i] < 32'(PHASE_ROUNDS + extra))
      tb_error($sformatf(
               "CNT_RETRAIN of %s moved by %0d in %0d rounds",
               env.side_name[i],
               v[i] - start_count[i],
               PHASE_ROUNDS + extra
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
// so that the abort stops its beat 2 in the packer. The probe of the packer's held flag gives the
// cycle in which the window took the message, and shows whether the message is still held once
// o_link_up of A has fallen. Write offsets around that cycle are tried until an abort holds the
// message. That retrain is made to fail (every lane reads zero, so no lane locks) and ends in a
// link-down.
localparam int HELD_OFFSETS = 25;  // write offsets tried, 0, -1, 1, -2, 2 and so on
localparam int HELD_ROUNDS = 2;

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
  int p_win;
  int d_hold;
  int d_take[8];
  int j;
  int n_tries;
  int fresh;
  int dropped;
  int n_held;
  int unsigned rises;
  bit kept;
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
  kd_ll_msg m;
  kd_ll_msg held;
  setup(0);
  env.bring_up(0, 1);
  env.track_link_down();
  traffic(1, 1, 0, 1);
  env.ll_sb[0].drops_are_retrains = 1;
  env.cycles(2000);
  if (!ll_probe_on) begin
    tb_error("the held flag of the packer cannot be probed in this build");
    return;
  end

  // which offset of A's slot the window takes, and the cycle of the take after the offer
  p_win = -1;
  d_hold = 0;
  for (int p = 0; p < 8; p++) begin
    t_offer = a_slot_cycle(8, p, 8);
    rises = held_rises[0];
    probe_one(t_offer, 64, m, t_acc, t_rise);
    env.cycles(200);
    d_take[p] = (held_rises[0] != rises) ? int'(held_rise_at[0] - t_offer) : -1;
    if (m == null) continue;
    tb_note($sformatf(
            "offer at slot cycle %0d: accepted after %0d cycles, position %0d, held flag up after %0d",
            p,
            t_acc - t_offer,
            m.placed ? m.pos : -1,
            d_take[p]
            ));
    if (p_win < 0 && m.placed && m.pos == 2 && t_acc == t_offer && d_take[p] >= 0) begin
      p_win  = p;
      d_hold = d_take[p];
    end
  end
  if (p_win < 0) begin
    tb_error("no single LL message offered at x8 was taken by the window");
    return;
  end

  // write offsets around the take until an abort leaves the message held
  kept = 0;
  n_tries = 0;
  held = null;
  read_both(REG_CNT_LL_FLUSH, f0);
  for (int k = 0; k < HELD_ROUNDS * HELD_OFFSETS && !kept; k++) begin
    j = ((k % HELD_OFFSETS) % 2 == 0) ? (k % HELD_OFFSETS) / 2 : -((k % HELD_OFFSETS) + 1) / 2;
    t_offer = a_slot_cycle(8, p_win, 16);
    t_access = t_offer + longint'(d_hold + j);
    rises = held_rises[0];
    n_tries++;
    fork
      probe_one(t_offer, 64, m, t_acc, t_rise);
      aimed_write(0, REG_CTRL, 32'h3, t_access, t_done);
      watch_a_drop(200, t_drop, fs, hdr);
    join
    if (m == null || t_drop == 0) begin
      tb_error($sformatf("write offset %0d: no message or no retrain", j));
      return;
    end
    env.cycles(16);
    kept = held_now[0] && held_rises[0] != rises && held_rise_at[0] >= t_acc;
    tb_note($sformatf(
            "write offset %0d from the take: accepted @%0d, access @%0d, held flag up @%0d, o_link_up low @%0d, message %s",
            j,
            t_acc,
            t_access,
            (held_rises[0] != rises) ? held_rise_at[0] : 0,
            t_drop,
            kept ? "held" : "not held"
            ));
    if (kept) begin
      held = m;
      break;
    end
    wait_retrained($sformatf("write offset %0d", j));
    env.cycles(1500);
    tb_note($sformatf("write offset %0d: %s", j, probe_outcome(m, t_rise, t_drop)));
  end
  if (!kept) begin
    tb_error($sformatf("no abort in %0d tries left a window message held", n_tries));
    return;
  end

  // the retrain of that abort cannot finish
  n_held = env.ll_sb[0].next_num;
  env.ll_sb[0].drops_are_retrains = 0;
  env.disrupt_bulk(1);
  env.cycles(env.lane[0].chan_delay());
  if (!held_now[0]) tb_error("the window message was not held through the abort");
  env.lane[0].lanes_off = 1;
  env.lane[1].lanes_off = 1;
  tb_note($sformatf("every lane reads zero from now on; the held message has number %0d", n_held));
  wait_down(0, 16384 + 4000, "failed retrain");
  wait_down(1, 4000, "failed retrain");
  t_down = env.down_at[0];
  env.lane[0].lanes_off = 0;
  env.lane[1].lanes_off = 0;
  env.cycles(4);
  $display("link-down interrupt of A %0d cycles after o_link_up fell", t_down - t_drop);
  if (t_down < t_drop + 16384)
    tb_error($sformatf(
             "link-down %0d cycles after the retrain started, before the 16,384-cycle limit",
             t_down - t_drop
             ));
  if (held_now[0]) tb_error("the packer still holds the window message after the link-down");
  read_both(REG_CNT_LL_FLUSH, f1);
  $display("held message tag %0d number %0d; CNT_LL_FLUSH A %0d to %0d, B %0d to %0d", held.tag,
           n_held, f0[0], f1[0], f0[1], f1[1]);
  if (held.placed) tb_error("the held message was placed before the link-down");
  if (f1[0] - f0[0] != 1)
    tb_error($sformatf("CNT_LL_FLUSH of A moved by %0d, one held message was dropped",
                       f1[0] - f0[0]));
  if (f1[1] != f0[1])
    tb_error($sformatf("CNT_LL_FLUSH of B moved by %0d with no LL message from B", f1[1] - f0[1]));

  // fresh messages after link-up take the numbers from 0 again, the held one among them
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
  foreach (env.ll_sb[0].placed_q[i]) begin
    m = env.ll_sb[0].placed_q[i];
    if (m.num != n_held) continue;
    fresh++;
    tb_note($sformatf(
            "fresh message tag %0d number %0d in position %0d: %0d verdicts, committed %0d, delivered %0d",
            m.tag,
            m.num,
            m.pos,
            m.verdicts,
            m.committed,
            m.delivered
            ));
    if (m.delivered != 1 || m.verdicts != 1 || !m.committed)
      tb_error($sformatf(
               "fresh message number %0d: %0d verdicts, committed %0d, delivered %0d times",
               n_held,
               m.verdicts,
               m.committed,
               m.delivered
               ));
  end
  if (fresh == 0) tb_error($sformatf("no fresh message took number %0d after link-up", n_held));
  if (held.placed) tb_error("the held message was placed after the link-down");
  $display("RESULT ll_held_down_x8 held on try %0d (write offset %0d from the take), number %0d dropped, CNT_LL_FLUSH +%0d, %0d fresh message(s) with that number committed once, %0d delivery errors",
           n_tries, j, n_held, f1[0] - f0[0], fresh, dropped);
  check_no_fresh_aborts("ll_held_down_x8");
endtask

// FINAL COPY QUEUE UNDER STRESS
// Saturated bulk and LL in both directions at 16 parity. Single symbols are aimed at the LL positions
// (message bytes, the tag, the LL bit, reserved descriptor bits and at x8 the window header), LL bits
// are set in payload flits without a message, slow flits (3 to t errors in both codewords) come ahead
// of runs of fast ones, and the FEC mode is switched between 16 and 8 parity under traffic. Every
// error is correctable. The first half runs at a moderate rate with room for spurious LL bits, the
// second with LL in every cycle and faults in half the flits. The probe gives the peak occupancy of
// the final copy queue of each joiner in each half.
localparam int FC_ENTRIES = 8;

function void fc_stress_rates(bit x8, bit hard);
  set_ll_rate(hard ? 100 : (x8 ? 25 : 50));
  for (int d = 0; d < 2; d++) begin
    env.lane[d].slow_fast = 1;
    env.lane[d].sym_permille = hard ? 400 : 200;
    env.lane[d].ll_fault_permille = hard ? 500 : 250;
    env.lane[d].spurious_permille = 200;
    env.lane[d].win_fault_permille = x8 ? (hard ? 500 : 250) : 0;
  end
endfunction

function void fc_report(string name, string half);
  string line;
  for (int s = 0; s < 2; s++) begin
    line = "";
    for (int k = 0; k <= 16; k++) line = {line, $sformatf(" %0d:%0d", k, fc_hist[s][k])};
    $display("%s, %s half: final copy queue of %s, cycles at each occupancy%s", name, half,
             env.side_name[s], line);
    if (fc_peak[s] > FC_ENTRIES)
      tb_error($sformatf("final copy queue of %s holds %0d entries", env.side_name[s], fc_peak[s]));
  end
  $display("RESULT %s_%s peak final copy queue occupancy A %0d (@%0d) B %0d (@%0d), %0d entries", name,
           half, fc_peak[0], fc_peak_at[0], fc_peak[1], fc_peak_at[1], FC_ENTRIES);
endfunction

task ll_fc_stress(bit x8);
  string name;
  string line;
  int fecs[4];
  int rx;
  int n;
  bit [31:0] v[2];
  bit [31:0] retrains[2];
  kd_ll_sb sb;
  kd_ll_fault_e kind;
  int peak;
  name = x8 ? "ll_fc_stress_x8" : "ll_fc_stress";
  fecs = '{1, 2, 1, 2};
  setup(0);
  env.bring_up(2, x8);
  env.track_link_down();
  read_both(REG_CNT_RETRAIN, retrains);
  for (int d = 0; d < 2; d++) env.ll_sb[d].keep_placed = 1;
  traffic(1, 1, 1, 1);
  fc_stress_rates(x8, 0);
  env.set_errors(1);
  env.cycles(1000);
  fc_clear();
  foreach (fecs[s]) begin
    if (s == 2) begin
      fc_stress_rates(x8, 1);
      fc_report(name, "moderate");
      peak = (fc_peak[0] > fc_peak[1]) ? fc_peak[0] : fc_peak[1];
      fc_clear();
    end
    env.cycles(rng.range(3000, 5000));
    request_switch(s % 2, fecs[s], x8);
    wait_switch(fecs[s], x8, 40000);
    env.check_modes(fecs[s], x8, name);
  end
  env.cycles(3000);
  fc_report(name, "hard");
  if (fc_peak[0] > peak) peak = fc_peak[0];
  if (fc_peak[1] > peak) peak = fc_peak[1];
  finish_traffic(0, 1, 0);
  expect_no_replays(name);
  if (!ll_probe_on) tb_error("the final copy queue cannot be probed in this build");
  $display("RESULT %s peak final copy queue occupancy %0d of %0d entries", name, peak, FC_ENTRIES);

  for (int d = 0; d < 2; d++) begin
    rx = 1 - d;
    sb = env.ll_sb[d];
    line = "";
    for (int k = 0; k < int'(LF_KINDS); k++) begin
      kind = kd_ll_fault_e'(k);
      line = {line, $sformatf(" %s %0d", kind.name(), env.lane[d].n_ll_faults[k])};
    end
    $display("%s: %0d slow flits, %0d fast flits after them, LL faults%s", env.lane[d].name,
             env.lane[d].n_slow_flits, env.lane[d].n_fast_flits, line);
    n = sb.check_exactly_once();
    $display(
        "RESULT %s %s: %0d copies, %0d resolved by one verdict, commits %0d clean and %0d with corrections elsewhere, %0d final copies (%0d window), %0d hidden (%0d window), %0d spurious, %0d slow-path verdicts, %0d not delivered exactly once",
        name, sb.name, env.llm[rx].n_spec_seen, env.llm[rx].n_key_checked, sb.n_commit_clean,
        sb.n_commit_corr_other, sb.n_final, sb.n_final_win, sb.n_hidden, sb.n_hidden_win,
        sb.n_spurious, sb.h_v8.n, n);
    if (env.llm[rx].n_spec_seen == 0) tb_error($sformatf("%s: no LL copy", sb.name));
    if (env.llm[rx].n_spec_seen != env.llm[rx].n_key_checked)
      tb_error($sformatf("%s: %0d copies and %0d of them resolved by a verdict", sb.name,
                         env.llm[rx].n_spec_seen, env.llm[rx].n_key_checked));
    if (sb.n_commit_bad != 0)
      tb_error($sformatf("%s: %0d commits from flits that failed or were corrected in the copy's bytes",
                         sb.name, sb.n_commit_bad));
    if (sb.n_commit_clean + sb.n_commit_corr_other == 0) tb_error($sformatf("%s: no commit", sb.name));
    if (sb.n_final == 0) tb_error($sformatf("%s: no final copy", sb.name));
    if (sb.n_hidden == 0) tb_error($sformatf("%s: no hidden message", sb.name));
    if (sb.n_spurious == 0) tb_error($sformatf("%s: no spurious copy", sb.name));
    if (sb.h_v8.n == 0) tb_error($sformatf("%s: no verdict from a slow flit", sb.name));
    if (x8 && (sb.n_final_win == 0 || sb.n_hidden_win == 0))
      tb_error($sformatf("%s: %0d final copies and %0d hidden messages from the window", sb.name,
                         sb.n_final_win, sb.n_hidden_win));
  end
  check_no_fresh_aborts(name);
  read_both(REG_CNT_RETRAIN, v);
  for (int i = 0; i < 2; i++) begin
    if (v[i] != retrains[i])
      tb_error($sformatf("CNT_RETRAIN of %s moved by %0d", env.side_name[i], v[i] - retrains[i]));
    if (env.n_downs[i] != 0) tb_error($sformatf("%s took the link down", env.side_name[i]));
  end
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
