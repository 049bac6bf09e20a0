// LL COPIES ACROSS A SLIP
// Every lane from A to B slips by some cycles under heavy LL traffic. The lane model reads the
// flits as the receiver does, so the LL checks stay strict until the retrain takes the link down.
task align_slip(int fec, int width, int cycles);
  string name;
  longint unsigned t_slip;
  int detect_bound;
  int n;
  name = $sformatf("align_slip_x%0d_p%0d", width ? 8 : 16, fec_t(fec) * 2);
  setup(0);
  env.bring_up(fec, width);
  env.track_link_down();
  traffic(1, 1, 1, 1);
  set_ll_rate(50);
  env.cycles(3000);

  env.lane[0].slip = cycles;
  env.ll_sb[0].chan_delay = env.lane[0].chan_delay();
  t_slip = tb_cycle;
  tb_note($sformatf("lanes A>B slip by %0d cycles", cycles));

  // FEC on: 8 uncorrectable statuses. FEC off: the replay limit, as in align_lost.
  detect_bound = (fec == 0) ? 9 * 1024 + 4 * env.lane[0].chan_delay() + 64 :
        8 * (width ? 8 : 4) + 40 + 64;
  n = 0;
  while (env.vif[0].link_up && env.vif[1].link_up && n < detect_bound + 20000) begin
    env.cycles(1);
    n++;
  end
  if (env.vif[0].link_up && env.vif[1].link_up) begin
    tb_error($sformatf("link still up %0d cycles after the slip", n));
    return;
  end
  $display("RESULT %s_detect %0d cycles bound %0d", name, int'(tb_cycle - t_slip), detect_bound);
  if (int'(tb_cycle - t_slip) > detect_bound)
    tb_error($sformatf(
             "retrain started %0d cycles after the slip, bound %0d", tb_cycle - t_slip, detect_bound
             ));

  n = 0;
  while (!(env.vif[0].link_up && env.vif[1].link_up) && n < 16384 + 2000) begin
    env.cycles(1);
    n++;
  end
  if (!(env.vif[0].link_up && env.vif[1].link_up)) begin
    tb_error($sformatf("link not up again %0d cycles after the retrain started", n));
    env.status();
    return;
  end
  check_resumed("after the retrain", 3000);
  finish_traffic(0, 0, 0);

  $display("RESULT %s_ll %0d LL flits read across the slip, %0d poisoned copies of them", name,
           env.ll_sb[0].n_misread, env.ll_sb[0].n_misread_copies);
  if (env.ll_sb[0].n_misread == 0) tb_error("no LL flit was read across the slip");
  for (int i = 0; i < 2; i++)
    if (env.n_downs[i] != 0)
      tb_error($sformatf("%s took the link down instead of retraining", env.side_name[i]));
endtask
