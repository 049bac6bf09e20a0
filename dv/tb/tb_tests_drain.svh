// AXI LINK-DOWN DRAIN
// The local manager of A takes R beats and B responses in one cycle of ten, so the drain of the
// reads open at A's link-down lasts longer than a bring-up. B takes the link down and enables it
// again at once, and the next bring-up must wait until A has answered every open request.
task axi_drain_slow();
  int owed;
  int opened;
  setup(0);
  env.bring_up(0, 0);
  env.track_link_down();
  traffic(1, 1, 1, 1);
  set_ll_rate(20);
  env.cycles(3000);

  env.mgr[0].rready_pct = 10;
  env.mgr[0].bready_pct = 10;
  env.cycles(200);
  tb_note("LINK_EN of B cleared and set again");
  env.apb[1].write(REG_CTRL, 32'h0);
  wait_down(0, 4000, "DOWN from B");
  owed   = 0;
  opened = 0;
  foreach (env.mgr[0].r_wait[i])
    foreach (env.mgr[0].r_wait[i][k]) begin
      owed += int'(env.mgr[0].r_wait[i][k].len) + 1 - env.mgr[0].r_wait[i][k].r_got;
      opened++;
    end
  $display("A: %0d reads open at the link-down interrupt, %0d R beats owed", opened, owed);
  if (owed < 200) tb_error($sformatf("only %0d R beats owed at the link-down", owed));
  env.apb[1].write(REG_CTRL, 32'h1);

  env.wait_link(60000, "after LINK_EN of B set again");
  $display(
      "RESULT axi_drain_slow: A up %0d cycles after its link-down, %0d R beats owed at 10%% RREADY",
      int'(env.up_at[0] - env.down_at[0]), owed);
  if (int'(env.up_at[0] - env.down_at[0]) < 5 * owed)
    tb_error("the link came up sooner than the drain at A can have ended");
  env.mgr[0].rready_pct = 100;
  env.mgr[0].bready_pct = 100;
  env.rearm_link_down(0);
  env.rearm_link_down(1);
  check_resumed("after the drain", 4000);
  finish_traffic(0, 0, 0);
  report_down_outcome();
  if (env.mgr[0].n_cut_done == 0) tb_error("no request of A ended across the link-down");
endtask
