// BRING-UP WITH A LOST READY, OTHER CASES
// The cases of bringup_ready_lost in the other direction, at x8, with 8 and 16 parity, with the READY
// lost twice and with stream traffic alone; included in kd_tests
task run_bringup(string name, output bit found);
  found = 1;
  case (name)
    "bringup_ready_lost_a": ready_lost_case(name, 0, 0, 0, 1, 1);
    "bringup_ready_lost_x8": ready_lost_case(name, 1, 0, 1, 1, 1);
    "bringup_ready_lost_p8": ready_lost_case(name, 1, 1, 0, 1, 1);
    "bringup_ready_lost_p16": ready_lost_case(name, 1, 2, 0, 1, 1);
    "bringup_ready_lost_twice": ready_lost_case(name, 1, 0, 0, 2, 1);
    "bringup_ready_lost_stream": ready_lost_case(name, 1, 0, 0, 1, 0);
    default: found = 0;
  endcase
endtask

localparam int READY_RESEND = 512;  // sideband resend period
localparam int READY_LEAD_MIN = 256;  // lead of the early transmitter that makes the case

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
