// BRING-UP WITH A LOST READY, OTHER CASES
// The cases of bringup_ready_lost in the other direction, at x8, with 8 and 16 parity, with the READY
// lost twice, with stream traffic alone, under a symbol storm and with a mode switch while the late
// adapter aligns; included in kd_tests
task run_bringup(string name, output bit found);
  found = 1;
  case (name)
    "bringup_ready_lost_a": ready_lost_case(name, 0, 0, 0, 1, 1);
    "bringup_ready_lost_x8": ready_lost_case(name, 1, 0, 1, 1, 1);
    "bringup_ready_lost_p8": ready_lost_case(name, 1, 1, 0, 1, 1);
    "bringup_ready_lost_p16": ready_lost_case(name, 1, 2, 0, 1, 1);
    "bringup_ready_lost_twice": ready_lost_case(name, 1, 0, 0, 2, 1);
    "bringup_ready_lost_stream": ready_lost_case(name, 1, 0, 0, 1, 0);
    "bringup_ready_lost_storm": ready_lost_storm(name);
    "bringup_ready_lost_switch": ready_lost_switch(name);
    default: found = 0;
  endcase
endtask

localparam int READY_RESEND = 512;  // sideband resend period
localparam int READY_LEAD_MIN = 256;  // lead of the early transmitter that makes the case
localparam int STORM_CYCLES = 4000;  // symbol storm after both adapters are up
localparam int SWITCH_OFFSET_MAX = 100;  // MODE_REQ write after the first flit of B
localparam int SWITCH_TIMEOUT = 20000;

// HELPERS

// What the early adapter has done by the first flit of the late one
task ready_lost_window(int early, int late, int timeout, output int unsigned replays,
                       output int unsigned requests, output longint unsigned beats);
  int n;
  n = 0;
  while (env.is_down[late] && n < timeout) begin
    @(negedge env.vif[0].clk);
    n++;
  end
  replays  = env.lane[early].n_replays;
  requests = env.axi_sb[early].n_aw + env.axi_sb[early].n_ar;
  beats    = env.src[early].n_beats;
endtask

task ready_lost_drop(int side, int timeout, output longint unsigned t_drop);
  int n;
  t_drop = 0;
  n = 0;
  while (t_drop == 0 && n < timeout) begin
    @(negedge env.vif[0].clk);
    if (!env.vif[side].link_up) t_drop = tb_cycle;
    n++;
  end
endtask

// THE CASE
// The READY of adapter lost is lost on the sideband in the bring-up, losses times in a row, so the
// other adapter sends flits and takes bulk that long before the late one. Saturated traffic, then a
// retrain started by the late adapter with the READY lost again. Nothing may be lost, duplicated or
// reordered, and the link neither goes down nor retrains by itself.
task ready_lost_case(string name, int lost, int fec, int width, int losses, bit all_classes);
  int early;
  int late;
  int unsigned replays;
  int unsigned requests;
  longint unsigned beats;
  longint unsigned t_drop;
  bit [31:0] retrains[2];
  early = lost;
  late  = 1 - lost;
  setup(32);
  env.track_link_down();
  for (int i = 0; i < 2; i++) env.ll_sb[i].drops_are_retrains = 1;
  traffic(all_classes, 1, all_classes, 1);
  set_ll_rate(all_classes ? 30 : 0);

  // bring-up
  env.lane[lost].sb_lose_type  = SB_READY;
  env.lane[lost].sb_lose_count = losses;
  env.apb_write_both(REG_MODE_REQ, {29'h0, width[0], fec[1:0]});
  env.apb_write_both(REG_CTRL, 32'h1);
  fork
    env.wait_link(60000, $sformatf("bring-up with the READY of %s lost", env.side_name[lost]));
    ready_lost_window(early, late, 60000, replays, requests, beats);
  join
  env.check_modes(fec, width, name);
  $display(
      "RESULT %s first flit of %s @%0d, of %s @%0d, %0d replays, %0d AXI requests and %0d stream beats taken by %s before",
      name, env.side_name[early], env.up_at[early], env.side_name[late], env.up_at[late], replays,
      requests, beats, env.side_name[early]);
  if (env.up_at[late] < env.up_at[early] + READY_LEAD_MIN + (losses - 1) * READY_RESEND)
    tb_error($sformatf(
             "%s's transmitter did not start %0d resend periods after %s's, the case was not reached",
             env.side_name[late], losses, env.side_name[early]));
  if (losses > 1 && replays < losses)
    tb_error($sformatf("%0d timeout replays of %s before the first flit of %s, expected %0d",
                       replays, env.side_name[early], env.side_name[late], losses));
  if (all_classes && requests == 0)
    tb_error($sformatf("%s took no AXI request before the first flit of %s", env.side_name[early],
                       env.side_name[late]));
  if (beats == 0)
    tb_error($sformatf("%s took no stream beat before the first flit of %s", env.side_name[early],
                       env.side_name[late]));
  env.cycles(3000);
  read_both(REG_CNT_RETRAIN, retrains);
  for (int i = 0; i < 2; i++)
    if (retrains[i] != 0)
      tb_error($sformatf("CNT_RETRAIN of %s is %0d after the bring-up", env.side_name[i],
                         retrains[i]));

  // retrain
  env.lane[lost].sb_lose_type  = SB_READY;
  env.lane[lost].sb_lose_count = losses;
  tb_note($sformatf("CTRL.RETRAIN of %s with the READY of %s lost again", env.side_name[late],
                    env.side_name[lost]));
  env.apb[late].write(REG_CTRL, 32'h3);
  ready_lost_drop(late, 200, t_drop);
  if (t_drop == 0)
    tb_error($sformatf("%s's link still up after CTRL.RETRAIN", env.side_name[late]));
  env.wait_link(20000, $sformatf("retrain with the READY of %s lost", env.side_name[lost]));
  env.lane[lost].sb_lose_count = 0;
  env.check_modes(fec, width, $sformatf("%s after the retrain", name));

  // end-to-end checks
  check_resumed("after the retrain", 3000);
  finish_traffic(0, 0, 0);
  check_no_fresh_aborts(name);
  for (int i = 0; i < 2; i++)
    if (env.n_downs[i] != 0) tb_error($sformatf("%s took the link down", env.side_name[i]));
endtask

// LL messages of B whose flit was read whole at A before A's first flit left, as counted by the
// scoreboard of B to A: how many, how many were committed and how many came as a final copy
function void ready_lost_early_ll(string name, output int unsigned early,
                                  output int unsigned final_copies);
  kd_ll_sb sb;
  kd_ll_msg m;
  longint unsigned arrival;
  int unsigned committed;
  int unsigned not_passed;
  int unsigned wrong;
  sb = env.ll_sb[1];
  early = 0;
  final_copies = 0;
  committed = 0;
  not_passed = 0;
  wrong = 0;
  foreach (sb.placed_q[i]) begin
    m = sb.placed_q[i];
    arrival = m.t_tx + 3 + longint'(env.lane[1].chan_delay());  // last beat, x16
    if (arrival >= env.up_at[0]) continue;
    early++;
    if (!m.passable) not_passed++;
    if (m.delivered != (m.passable ? 1 : 0)) wrong++;
    if (m.delivered == 1 && m.committed) committed++;
    if (m.delivered == 1 && !m.committed) final_copies++;
  end
  $display(
      "RESULT %s %0d LL messages of B in flits that reached A before A's first flit @%0d: %0d committed, %0d delivered by a final copy after a poison, %0d in flits that never passed, %0d not delivered exactly once",
      name, early, env.up_at[0], committed, final_copies, not_passed, wrong);
  if (early == 0) tb_error("no LL message of B reached A before A's first flit");
  if (final_copies == 0)
    tb_error("no LL message of B that reached A before A's first flit came as a final copy");
  if (not_passed != 0)
    tb_error($sformatf("%0d LL messages of B before A's first flit in flits that never passed",
                       not_passed));
endfunction

// The checks shared by the storm and the switch: every LL message of a passing flit delivered once,
// no fresh message aborted, and neither a retrain nor a link-down
task ready_lost_common(string name);
  bit [31:0] retrains[2];
  int n;
  for (int d = 0; d < 2; d++) begin
    n = env.ll_sb[d].check_exactly_once();
    $display("RESULT %s %s: %0d messages placed, %0d final copies, %0d not delivered exactly once",
             name, env.ll_sb[d].name, env.ll_sb[d].placed_q.size(), env.ll_sb[d].n_final, n);
    if (env.ll_sb[d].placed_q.size() == 0)
      tb_error($sformatf("%s: no LL message placed", env.ll_sb[d].name));
    if (env.ll_sb[d].n_commit_bad != 0)
      tb_error($sformatf("%s: %0d commits from flits that failed or were corrected in the copy's bytes",
                         env.ll_sb[d].name, env.ll_sb[d].n_commit_bad));
  end
  check_no_fresh_aborts(name);
  read_both(REG_CNT_RETRAIN, retrains);
  for (int i = 0; i < 2; i++) begin
    if (retrains[i] != 0)
      tb_error($sformatf("CNT_RETRAIN of %s is %0d", env.side_name[i], retrains[i]));
    if (env.link_drops[i] != 0)
      tb_error($sformatf("o_link_up of %s fell %0d times", env.side_name[i], env.link_drops[i]));
    if (env.n_downs[i] != 0) tb_error($sformatf("%s took the link down", env.side_name[i]));
  end
endtask

// THE STORM
// 16 parity at x16 with up to eight random symbols in every codeword from the bring-up on, B's
// READY lost, saturated bulk and LL in 30% of the cycles both ways. B's flits that reach A before
// A's transmitter starts carry corrected LL messages, which must be delivered once, committed or by
// their final copy, while their payload is refused and resent.
task ready_lost_storm(string name);
  int unsigned early;
  int unsigned final_copies;
  setup(32);
  env.track_link_down();
  for (int i = 0; i < 2; i++) begin
    env.ll_sb[i].drops_are_retrains = 1;
    env.ll_sb[i].keep_placed = 1;
  end
  traffic(1, 1, 1, 1);
  set_ll_rate(30);
  symbol_errors(1000, 0, 8);
  env.set_errors(1);

  env.lane[1].sb_lose_type  = SB_READY;
  env.lane[1].sb_lose_count = 1;
  env.apb_write_both(REG_MODE_REQ, 32'h2);
  env.apb_write_both(REG_CTRL, 32'h1);
  env.wait_link(60000, "bring-up with B's READY lost");
  env.lane[1].sb_lose_count = 0;
  env.check_modes(2, 0, name);
  $display("RESULT %s first flit of B @%0d, of A @%0d", name, env.up_at[1], env.up_at[0]);
  if (env.up_at[0] < env.up_at[1] + READY_LEAD_MIN)
    tb_error("A's transmitter did not start a resend period after B's, the case was not reached");

  env.cycles(STORM_CYCLES);
  finish_traffic(1, 1, 1);
  for (int d = 0; d < 2; d++)
    $display("RESULT %s %s: %0d corrected flits, %0d corrected symbols, %0d flits to drop",
             name, env.lane[d].name, env.lane[d].n_corrected_flits, env.lane[d].sym_corrected,
             env.lane[d].n_fail);
  ready_lost_early_ll(name, early, final_copies);
  ready_lost_common(name);
endtask

// THE SWITCH
// B's READY lost, saturated bulk and LL in 30% of the cycles both ways, and a MODE_REQ write on B 0
// to 100 cycles after its first flit, while A still aligns. The seed picks the pair of modes: 8 to 16
// parity, 16 parity to FEC off, or 16 parity from x16 to x8. The switch must finish on both
// adapters with no retrain or link-down.
task ready_lost_switch(string name);
  int modes[3][3];
  int pick;
  int from_fec;
  int to_fec;
  int to_width;
  int offset;
  int n;
  longint unsigned t_write;
  bit [31:0] status;
  bit [31:0] mode_req[2];
  modes = '{'{1, 2, 0}, '{2, 0, 0}, '{2, 2, 1}};  // FEC before, FEC and width after
  pick = (env.seed % 3 + 2) % 3;
  from_fec = modes[pick][0];
  to_fec = modes[pick][1];
  to_width = modes[pick][2];
  setup(32);
  env.track_link_down();
  for (int i = 0; i < 2; i++) begin
    env.ll_sb[i].drops_are_retrains = 1;
    env.ll_sb[i].keep_placed = 1;
  end
  traffic(1, 1, 1, 1);
  set_ll_rate(30);

  // bring-up, and the write while A aligns
  env.lane[1].sb_lose_type  = SB_READY;
  env.lane[1].sb_lose_count = 1;
  env.apb_write_both(REG_MODE_REQ, {29'h0, 1'b0, 2'(from_fec)});
  env.apb_write_both(REG_CTRL, 32'h1);
  n = 0;
  while (env.is_down[1] && n < 60000) begin
    env.cycles(1);
    n++;
  end
  if (env.is_down[1]) begin
    tb_error("B sent no flit in the bring-up");
    return;
  end
  offset = rng.range(0, SWITCH_OFFSET_MAX);
  env.cycles(offset);
  t_write = tb_cycle;
  request_switch(1, to_fec, to_width);
  env.apb[1].read(REG_STATUS, status);
  $display(
      "RESULT %s %s to %s, MODE_REQ of B written @%0d, %0d cycles after its first flit, STATUS of B %08h (link state %0d)",
      name, mode_str(from_fec, 0), mode_str(to_fec, to_width), t_write, t_write - env.up_at[1],
      status, status[3:0]);
  if (!env.is_down[0])
    tb_error("A's transmitter started before the MODE_REQ write of B ended, the case was not reached");
  if (!status[5]) tb_error("SWITCH_BUSY of B not set after its MODE_REQ write");

  env.wait_link(60000, "bring-up with B's READY lost");
  env.lane[1].sb_lose_count = 0;
  $display("RESULT %s first flit of B @%0d, of A @%0d", name, env.up_at[1], env.up_at[0]);
  if (env.up_at[0] < env.up_at[1] + READY_LEAD_MIN)
    tb_error("A's transmitter did not start a resend period after B's, the case was not reached");

  // the switch on both adapters
  wait_switch(to_fec, to_width, SWITCH_TIMEOUT);
  env.check_modes(to_fec, to_width, name);
  read_both(REG_MODE_REQ, mode_req);
  for (int i = 0; i < 2; i++)
    if (mode_req[i][2:0] != {1'(to_width), 2'(to_fec)})
      tb_error($sformatf("MODE_REQ of %s reads %08h after the switch to %s", env.side_name[i],
                         mode_req[i], mode_str(to_fec, to_width)));
  for (int d = 0; d < 2; d++) begin
    $display("RESULT %s %s: %0d switches seen (first flit in the new mode @%0d), %0d replays", name,
             env.lane[d].name, env.lane[d].switches.size(),
             (env.lane[d].switches.size() > 0) ? env.lane[d].switches[0].at_cycle : 0,
             env.lane[d].n_replays);
    if (env.lane[d].switches.size() > 1)
      tb_error($sformatf("%s: %0d switches seen, expected at most one", env.lane[d].name,
                         env.lane[d].switches.size()));
  end
  if (env.lane[1].switches.size() != 1)
    tb_error($sformatf("%s: %0d switches seen, expected one", env.lane[1].name,
                       env.lane[1].switches.size()));

  // traffic in the new mode, then the end-to-end checks
  check_resumed("after the switch", 3000);
  finish_traffic(0, 0, 0);
  ready_lost_common(name);
endtask
