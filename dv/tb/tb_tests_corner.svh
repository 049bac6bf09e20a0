// CORNER CASES OF THE SPECIFICATION
// Requests that meet at the top level: a MODE_REQ write while the own SWITCH request waits, a
// repair that meets a retrain, AXI requests in the first cycle of link-up, the WRR service bound
// and shares, a link-down in the align state, SWITCH_BUSY, included in kd_tests
task run_corner(string name, output bit found);
  found = 1;
  case (name)
    "mode_req_in_switch": mode_req_in_switch();
    "repair_in_retrain": repair_in_retrain();
    "axi_up_first_cycle": axi_up_first_cycle();
    "wrr_return": wrr_return();
    "irq_down_align": irq_down_align();
    "switch_busy_write": switch_busy_write();
    default: found = 0;
  endcase
endtask

// Sideband message types and their acknowledges
localparam bit [7:0] SB_SWITCH = 8'h44;
localparam bit [7:0] SB_REPAIR = 8'h55;
localparam bit [7:0] SB_ACK = 8'h80;

// Sideband delay that widens the window between a request and its acknowledge
localparam int CORNER_SB_DLY = 160;

// STATUS link states
localparam int LS_ALIGN = 3;
localparam int LS_DRAIN = 8;

// SIDEBAND WATCH
// Whole messages at the transmit and receive pins of both adapters
typedef struct {
  int side;
  bit rx;
  bit [7:0] b[8];
  longint unsigned t_start;
  longint unsigned t_end;
} corner_sb_t;

bit corner_on;
corner_sb_t corner_sb_log[$];
int corner_sb_n[2][2];
bit [7:0] corner_sb_buf[2][2][8];
longint unsigned corner_sb_t0[2][2];

task corner_sb_watch();
  bit v;
  bit [7:0] d;
  corner_sb_t m;
  while (corner_on) begin
    @(negedge env.vif[0].clk);
    for (int i = 0; i < 2; i++) begin
      for (int r = 0; r < 2; r++) begin
        v = r ? env.vif[i].sb_rx_valid : env.vif[i].sb_tx_valid;
        d = r ? env.vif[i].sb_rx_data : env.vif[i].sb_tx_data;
        if (!env.vif[i].rst_n || !v) begin
          corner_sb_n[i][r] = 0;
          continue;
        end
        if (corner_sb_n[i][r] == 0) corner_sb_t0[i][r] = tb_cycle;
        corner_sb_buf[i][r][corner_sb_n[i][r]] = d;
        corner_sb_n[i][r]++;
        if (corner_sb_n[i][r] == SB_MSG_BYTES) begin
          m.side = i;
          m.rx = r[0];
          for (int k = 0; k < 8; k++) m.b[k] = corner_sb_buf[i][r][k];
          m.t_start = corner_sb_t0[i][r];
          m.t_end = tb_cycle;
          corner_sb_log.push_back(m);
          corner_sb_n[i][r] = 0;
        end
      end
    end
  end
endtask

// Index of the first message of a type at one side's pins that starts at or after a cycle, or -1
function int corner_sb_find(int side, bit rx, bit [7:0] kind, longint unsigned since);
  foreach (corner_sb_log[k])
  if (corner_sb_log[k].side == side && corner_sb_log[k].rx == rx &&
      corner_sb_log[k].b[0] == kind && corner_sb_log[k].t_start >= since)
    return k;
  return -1;
endfunction

// Waits for a message; returns its index or -1 after the timeout
task corner_sb_wait(int side, bit rx, bit [7:0] kind, longint unsigned since, int timeout,
                    output int index);
  int n;
  n = 0;
  index = corner_sb_find(side, rx, kind, since);
  while (index < 0 && n < timeout) begin
    env.cycles(1);
    n++;
    index = corner_sb_find(side, rx, kind, since);
  end
endtask

// Common setup with a wide sideband
task corner_setup(int sb_dly);
  for (int d = 0; d < 2; d++) env.lane[d].sb_dly = sb_dly;
  setup(0);
  corner_on = 1;
  fork
    corner_sb_watch();
  join_none
endtask

function bit [31:0] mode_word(int fec, int width);
  return {29'h0, width[0], fec[1:0]};
endfunction

// A further link-down interrupt at side i, counted from a count taken before the event
task corner_wait_down(int i, int unsigned seen, int timeout, string what);
  int n;
  n = 0;
  while (env.n_downs[i] == seen && n < timeout) begin
    env.cycles(1);
    n++;
  end
  if (env.n_downs[i] == seen)
    tb_error($sformatf("%s: no link-down at %s within %0d cycles", what, env.side_name[i], timeout));
endtask

// Both adapters up and every switch finished
task corner_settle(string what, int timeout);
  bit [31:0] st[2];
  int n;
  n = 0;
  forever begin
    read_both(REG_STATUS, st);
    if (int'(st[0][3:0]) == LS_UP && int'(st[1][3:0]) == LS_UP && !st[0][5] && !st[1][5]) break;
    if (n >= timeout) begin
      tb_error($sformatf(
               "%s: link not settled after %0d cycles (STATUS %08h, %08h)", what, n, st[0], st[1]));
      env.status();
      return;
    end
    env.cycles(20);
    n += 20;
  end
endtask

// STATUS AND IRQ_STATUS READ BACK TO BACK
// Reads alternate between STATUS and IRQ_STATUS, one access every two cycles, so SWITCH_BUSY and
// the mode-switch-done bit are each seen every four cycles
kd_apb_req busy_reads[2][$];

task busy_trace(int i, int n);
  kd_apb_req r;
  busy_reads[i] = {};
  for (int k = 0; k < 2 * n; k++) begin
    r = new();
    r.write = 0;
    r.addr = (k % 2 == 0) ? REG_STATUS : REG_IRQ_STATUS;
    r.strb = 0;
    busy_reads[i].push_back(r);
    env.apb[i].q.push_back(r);
  end
endtask

function kd_apb_req mode_write_req(int fec, int width);
  kd_apb_req w;
  w = new();
  w.write = 1;
  w.addr = REG_MODE_REQ;
  w.wdata = mode_word(fec, width);
  w.strb = 4'hF;
  return w;
endfunction

// A MODE_REQ write followed directly by n STATUS and IRQ_STATUS pairs; returns the write's access
// cycle
task busy_write(int i, int fec, int width, int n, output longint unsigned t_done);
  kd_apb_req w;
  w = mode_write_req(fec, width);
  tb_note($sformatf("MODE_REQ of %s: %s, STATUS read back to back", env.side_name[i],
                    mode_str(fec, width)));
  env.apb[i].q.push_back(w);
  busy_trace(i, n);
  while (!w.done) env.cycles(1);
  t_done = w.t_done;
endtask

task busy_wait_reads(int i);
  while (!busy_reads[i][busy_reads[i].size()-1].done) env.cycles(1);
endtask

// Cycle at which side i has switched both ways in switch number sw of the run: its own first flit
// in the new mode has left its pins and the peer's has reached them
function longint unsigned switch_done_at(int i, int sw);
  longint unsigned t_tx;
  longint unsigned t_rx;
  if (env.lane[i].switches.size() <= sw || env.lane[1-i].switches.size() <= sw) return 0;
  t_tx = env.lane[i].switches[sw].at_cycle;
  t_rx = env.lane[1-i].switches[sw].at_cycle + longint'(env.lane[1-i].chan_delay());
  return (t_tx > t_rx) ? t_tx : t_rx;
endfunction

// SWITCH_BUSY reads 0 before t_open_lo and 1 from t_open_hi until the switch closes, falls once near
// t_done and stays 0, and IRQ_STATUS bit 6 is set one cycle after it falls. The transmitter takes
// the slot of its first new flit a few cycles before that flit is at the pins, and the receiver runs
// in the new mode within the lane pipeline of the peer's flit reaching its pins, so the fall is
// accepted from 8 cycles before t_done to 32 after it.
localparam int BUSY_EARLY = 8;
localparam int BUSY_LATE = 32;

task busy_check(int i, longint unsigned t_open_lo, longint unsigned t_open_hi,
                longint unsigned t_done, string what, longint unsigned t_first_done = 0);
  longint unsigned t_last_busy;
  longint unsigned t_clear;
  longint unsigned t_first_busy;
  longint unsigned t_irq;
  longint unsigned t;
  bit busy;
  bit cleared;
  if (t_done == 0) begin
    tb_error($sformatf("%s: no switch at the pins of both directions", what));
    return;
  end
  cleared = 0;
  t_clear = 0;
  t_last_busy = 0;
  t_first_busy = 0;
  t_irq = 0;
  foreach (busy_reads[i][k]) begin
    t = busy_reads[i][k].t_done;
    if (busy_reads[i][k].addr == REG_IRQ_STATUS) begin
      if (busy_reads[i][k].rdata[6] && t_irq == 0) t_irq = t;
      continue;
    end
    busy = busy_reads[i][k].rdata[5];
    if (busy && t_first_busy == 0) t_first_busy = t;
    if (busy && t < t_open_lo)
      tb_error($sformatf("%s: SWITCH_BUSY 1 @%0d, before the switch could open @%0d", what, t,
                         t_open_lo));
    if (!busy && t >= t_open_hi && t_first_busy == 0)
      tb_error($sformatf("%s: SWITCH_BUSY 0 @%0d, after the switch opened @%0d", what, t,
                         t_open_hi));
    if (busy) t_last_busy = t;
    if (!busy && t_first_busy != 0 && !cleared) begin
      cleared = 1;
      t_clear = t;
    end
    if (busy && cleared)
      tb_error($sformatf("%s: SWITCH_BUSY set again @%0d after it fell @%0d", what, t, t_clear));
  end
  if (t_first_busy == 0) begin
    tb_error($sformatf("%s: SWITCH_BUSY never read 1", what));
    return;
  end
  if (!cleared) begin
    tb_error($sformatf("%s: SWITCH_BUSY still set at the last read @%0d", what,
                       busy_reads[i][busy_reads[i].size()-1].t_done));
    return;
  end
  $display(
      "%s: SWITCH_BUSY 1 from @%0d to @%0d, 0 @%0d; switched both ways @%0d (%0d); IRQ_STATUS bit 6 first read @%0d",
      what, t_first_busy, t_last_busy, t_clear, t_done, int'(t_clear) - int'(t_done), t_irq);
  if (t_clear + BUSY_EARLY < t_done)
    tb_error($sformatf("%s: SWITCH_BUSY 0 @%0d, before both directions switched @%0d", what,
                       t_clear, t_done));
  if (t_last_busy > t_done + BUSY_LATE)
    tb_error($sformatf(
             "%s: SWITCH_BUSY still 1 @%0d, both directions switched @%0d (derived bound %0d cycles)",
             what, t_last_busy, t_done, BUSY_LATE));
  if (t_irq == 0) tb_error($sformatf("%s: IRQ_STATUS bit 6 not set after the switch", what));
  else if (t_first_done != 0) begin
    // a kept write opened the next switch as the first one finished: bit 6 for the first one
    if (t_irq + BUSY_EARLY < t_first_done || t_irq > t_first_done + BUSY_LATE + 4)
      tb_error($sformatf("%s: IRQ_STATUS bit 6 first read @%0d, the first switch finished @%0d",
                         what, t_irq, t_first_done));
  end else if (t_irq <= t_last_busy || t_irq > t_clear + 3)
    tb_error($sformatf("%s: IRQ_STATUS bit 6 first read @%0d, SWITCH_BUSY last 1 @%0d and 0 @%0d",
                       what, t_irq, t_last_busy, t_clear));
endtask

// No switch opens: every read shows 0
task busy_check_none(int i, string what);
  foreach (busy_reads[i][k])
  if (busy_reads[i][k].addr == REG_STATUS && busy_reads[i][k].rdata[5]) begin
    tb_error($sformatf("%s: SWITCH_BUSY 1 @%0d with no switch to run", what,
                       busy_reads[i][k].t_done));
    break;
  end
endtask

// SWITCH requests with distinct sequence numbers sent by one side since a cycle
function int switch_requests(int side, longint unsigned since);
  int n;
  int last_seq;
  n = 0;
  last_seq = -1;
  foreach (corner_sb_log[k])
  if (corner_sb_log[k].side == side && !corner_sb_log[k].rx &&
      corner_sb_log[k].b[0] == SB_SWITCH && corner_sb_log[k].t_start >= since &&
      int'(corner_sb_log[k].b[1]) != last_seq) begin
    n++;
    last_seq = int'(corner_sb_log[k].b[1]);
  end
  return n;
endfunction

// MODE_REQ WRITTEN WHILE THE OWN SWITCH REQUEST WAITS
// The first write sends SWITCH; the second lands after the request has left the pins and before its
// acknowledge has come back. The request on its way keeps the first mode. A second mode starts a
// second switch once the first has finished, with SWITCH_BUSY set throughout; a repeat of the first
// mode adds nothing.
task mode_req_in_switch();
  int cases[4][5];  // side, first fec, first width, second fec, second width
  int sw_before[2];
  int req;
  int ack;
  int side;
  int want;
  int got;
  int from_peer;
  longint unsigned t_write;
  longint unsigned t_second;
  bit [31:0] v[2];
  kd_apb_req w2;
  int gap;
  cases = '{'{0, 2, 0, 1, 0}, '{0, 0, 0, 0, 0}, '{1, 1, 1, 2, 0}, '{1, 0, 1, 0, 1}};
  corner_setup(CORNER_SB_DLY);
  env.bring_up(0, 0);
  traffic(1, 1, 1, 1);
  set_ll_rate(10);
  env.cycles(2000);
  label_gaps(GAP_NONE);

  foreach (cases[k]) begin
    side = cases[k][0];
    want = (cases[k][1] == cases[k][3] && cases[k][2] == cases[k][4]) ? 1 : 2;
    for (int d = 0; d < 2; d++) sw_before[d] = env.lane[d].switches.size();
    env.apb_write_both(REG_IRQ_STATUS, 32'h40);
    label_gaps(GAP_SWITCH);
    busy_write(side, cases[k][1], cases[k][2], 2000, t_write);
    corner_sb_wait(side, 0, SB_SWITCH, t_write, 2000, req);
    if (req < 0) begin
      tb_error($sformatf("case %0d: no SWITCH request from %s after the MODE_REQ write", k,
                         env.side_name[side]));
      return;
    end

    // halfway through the round trip of the request, ahead of the queued reads
    while (tb_cycle < corner_sb_log[req].t_end + CORNER_SB_DLY / 2) env.cycles(1);
    tb_note($sformatf("case %0d: second MODE_REQ of %s (%s) while SWITCH waits", k,
                      env.side_name[side], mode_str(cases[k][3], cases[k][4])));
    w2 = mode_write_req(cases[k][3], cases[k][4]);
    env.apb[side].q.push_front(w2);
    while (!w2.done) env.cycles(1);
    t_second = w2.t_done;
    ack = corner_sb_find(side, 1, SB_SWITCH | SB_ACK, corner_sb_log[req].t_end);
    if (ack >= 0 && corner_sb_log[ack].t_end <= t_second)
      tb_error($sformatf(
               "case %0d: the acknowledge reached %s @%0d, before the second write ended @%0d", k,
               env.side_name[side], corner_sb_log[ack].t_end, t_second));
    busy_wait_reads(side);

    wait_switch(cases[k][3], cases[k][4], 60000);
    env.cycles(3000);
    label_gaps(GAP_NONE);
    env.check_modes(cases[k][3], cases[k][4], "mode_req_in_switch");
    read_both(REG_MODE_REQ, v);
    for (int i = 0; i < 2; i++)
      if (v[i][2:0] != mode_word(cases[k][3], cases[k][4]))
        tb_error($sformatf("case %0d: MODE_REQ of %s reads %08h, expected %s", k,
                           env.side_name[i], v[i], mode_str(cases[k][3], cases[k][4])));

    // the first switch reaches the first mode, then a second one the second mode
    for (int d = 0; d < 2; d++) begin
      got = env.lane[d].switches.size() - sw_before[d];
      if (got != want)
        tb_error($sformatf("case %0d: %s saw %0d switches, expected %0d", k, env.lane[d].name,
                           got, want));
      else if (env.lane[d].switches[sw_before[d]].fec != cases[k][1] ||
               env.lane[d].switches[sw_before[d]].width != cases[k][2])
        tb_error($sformatf(
                 "case %0d: %s switched first to %s, the request on its way asked for %s", k,
                 env.lane[d].name, mode_str(env.lane[d].switches[sw_before[d]].fec,
                                            env.lane[d].switches[sw_before[d]].width),
                 mode_str(cases[k][1], cases[k][2])));
    end
    got = switch_requests(side, t_write);
    from_peer = switch_requests(1 - side, t_write);
    $display("case %0d: %0d SWITCH requests from %s and %0d from the peer, expected %0d and 0", k,
             got, env.side_name[side], from_peer, want);
    if (got != want || from_peer != 0)
      tb_error($sformatf("case %0d: %0d SWITCH requests from %s and %0d from the peer, expected %0d and 0",
                         k, got, env.side_name[side], from_peer, want));
    busy_check(side, t_write + 1, t_write + 1, switch_done_at(side, sw_before[side] + want - 1),
               $sformatf("case %0d at %s", k, env.side_name[side]),
               (want == 2) ? switch_done_at(side, sw_before[side]) : 0);
    env.cycles(1000);
  end

  gap = gap_of(GAP_SWITCH);
  $display("RESULT mode_req_in_switch_gap %0d cycles target 256", gap);
  if (gap > 256) tb_error($sformatf("%0d cycles without payload during a switch", gap));
  finish_traffic(0, 0, 0);
  corner_on = 0;
endtask

// SWITCH_BUSY AFTER A MODE_REQ WRITE
// The writer's flag is set from the cycle after the write, the peer's from the cycle after it
// accepts the SWITCH request, and both fall when the adapter has switched both ways. A write of the
// mode in use opens nothing. In a tie the follower's switch stays open and the leader's follows.
task switch_busy_write();
  int sw[2];
  int req;
  int ack;
  longint unsigned t_write;
  longint unsigned t_other;
  bit [31:0] v[2];
  corner_setup(8);
  env.bring_up(0, 0);
  traffic(1, 1, 1, 1);
  set_ll_rate(10);
  env.cycles(2000);

  // a write that starts a switch, from either side, with the peer traced as well
  for (int i = 0; i < 2; i++) begin
    for (int d = 0; d < 2; d++) sw[d] = env.lane[d].switches.size();
    env.apb_write_both(REG_IRQ_STATUS, 32'h40);
    busy_trace(1 - i, 1000);
    busy_write(i, i ? 0 : 2, 0, 1000, t_write);
    busy_wait_reads(i);
    busy_wait_reads(1 - i);
    wait_switch(i ? 0 : 2, 0, 40000);
    busy_check(i, t_write + 1, t_write + 1, switch_done_at(i, sw[i]),
               $sformatf("switch from %s, writer", env.side_name[i]));
    req = corner_sb_find(1 - i, 1, SB_SWITCH, t_write);
    ack = corner_sb_find(1 - i, 0, SB_SWITCH | SB_ACK, t_write);
    if (req < 0 || ack < 0) tb_error("no SWITCH request and acknowledge at the peer's pins");
    else
      busy_check(1 - i, corner_sb_log[req].t_end, corner_sb_log[ack].t_start + 2,
                 switch_done_at(1 - i, sw[1-i]), $sformatf("switch from %s, peer",
                                                           env.side_name[i]));
    env.cycles(1000);
  end

  // a write of the mode in use opens nothing
  for (int i = 0; i < 2; i++) begin
    for (int d = 0; d < 2; d++) sw[d] = env.lane[d].switches.size();
    busy_write(i, 0, 0, 200, t_write);
    busy_wait_reads(i);
    busy_check_none(i, $sformatf("mode in use from %s", env.side_name[i]));
    for (int d = 0; d < 2; d++)
      if (env.lane[d].switches.size() != sw[d])
        tb_error($sformatf("%s switched after a write of the mode in use", env.lane[d].name));
    if (switch_requests(i, t_write) != 0)
      tb_error($sformatf("%s sent SWITCH after a write of the mode in use", env.side_name[i]));
  end

  // both request at once: the leader's switch runs on both, the follower's stays open through it
  for (int d = 0; d < 2; d++) sw[d] = env.lane[d].switches.size();
  env.apb_write_both(REG_IRQ_STATUS, 32'h40);
  fork
    busy_write(0, 1, 0, 1000, t_write);
    busy_write(1, 2, 0, 1000, t_other);
  join
  if (t_write != t_other)
    tb_error($sformatf("the two writes ended @%0d and @%0d", t_write, t_other));
  busy_wait_reads(0);
  busy_wait_reads(1);
  wait_switch(1, 0, 40000);
  env.cycles(3000);
  busy_check(0, t_write + 1, t_write + 1, switch_done_at(0, sw[0]), "tie, leader A");
  busy_check(1, t_other + 1, t_other + 1, switch_done_at(1, sw[1]), "tie, follower B");
  for (int d = 0; d < 2; d++)
    if (env.lane[d].switches.size() != sw[d] + 1)
      tb_error($sformatf("%s: %0d switches after the tie, expected 1", env.lane[d].name,
                         env.lane[d].switches.size() - sw[d]));
  read_both(REG_STATUS, v);
  for (int i = 0; i < 2; i++)
    if (v[i][5])
      tb_error($sformatf("SWITCH_BUSY of %s set after the dropped request", env.side_name[i]));
  read_both(REG_MODE_REQ, v);
  for (int i = 0; i < 2; i++)
    if (v[i][2:0] != mode_word(1, 0))
      tb_error($sformatf("MODE_REQ of %s reads %08h after the tie, expected the leader's %s",
                         env.side_name[i], v[i], mode_str(1, 0)));
  finish_traffic(0, 0, 0);
  corner_on = 0;
endtask

// LINK-DOWN IN THE ALIGN STATE
// Every link-down from the align state sets IRQ_STATUS bit 1 from the second cycle of the drain
// state, and o_irq follows a cycle later. A bring-up that ends in the train state sets no bit.
localparam int LS_TRAIN = 2;

longint unsigned irq_rise_at;
bit irq_watch_on;

task irq_watch(int i);
  bit prev;
  prev = 1;
  while (irq_watch_on) begin
    @(negedge env.vif[i].clk);
    if (env.vif[i].irq && !prev && irq_rise_at == 0) irq_rise_at = tb_cycle;
    prev = env.vif[i].irq;
  end
endtask

task state_wait(int i, int state, int timeout, output bit seen);
  bit [31:0] st;
  longint unsigned t0;
  t0 = tb_cycle;
  seen = 0;
  while (tb_cycle < t0 + longint'(timeout)) begin
    env.apb[i].read(REG_STATUS, st);
    if (int'(st[3:0]) == state && !env.vif[i].link_up) begin
      seen = 1;
      return;
    end
  end
endtask

task irq_down_align();
  int cases[6][3];  // side, state, cause: 0 own LINK_EN, 1 the peer's LINK_EN, 2 reset of the peer
  bit [31:0] v;
  bit seen;
  bit expect_bit;
  int n;
  int side;
  int cause;
  longint unsigned t_event;
  longint unsigned t_drain;
  longint unsigned t_bit;
  cases = '{
      '{0, LS_ALIGN, 0},
      '{1, LS_ALIGN, 0},
      '{0, LS_ALIGN, 1},
      '{1, LS_ALIGN, 1},
      '{0, LS_ALIGN, 2},
      '{0, LS_TRAIN, 0}
  };
  // a short sideband, so that a message of the peer lands inside the align state
  corner_setup(8);
  env.bring_up(0, 0);
  env.track_link_down();
  traffic(1, 1, 1, 0);
  env.cycles(2000);

  foreach (cases[k]) begin
    side = cases[k][0];
    cause = cases[k][2];
    expect_bit = (cases[k][1] == LS_ALIGN);
    env.disrupt_bulk(1);
    tb_note($sformatf("case %0d: LINK_EN of B cleared and set to start a bring-up", k));
    env.apb[1].write(REG_CTRL, 32'h0);
    n = 0;
    while ((env.vif[0].link_up || env.vif[1].link_up) && n < 4000) begin
      env.cycles(1);
      n++;
    end
    env.cycles(200);
    env.apb_write_both(REG_IRQ_STATUS, 32'h3);
    // A message from the peer takes the sideband delay to arrive. The side's first READY is lost to
    // widen the align window.
    if (cause != 0) begin
      env.lane[side].sb_lose_type  = 8'h77;
      env.lane[side].sb_lose_count = 1;
    end
    env.apb[1].write(REG_CTRL, 32'h1);
    state_wait(side, cases[k][1], 40000, seen);
    if (!seen) begin
      tb_error($sformatf("case %0d: %s never read link state %0d", k, env.side_name[side],
                         cases[k][1]));
      continue;
    end
    env.apb[side].read(REG_IRQ_STATUS, v);
    if (v[1:0] != 0)
      tb_error($sformatf("case %0d: IRQ_STATUS of %s reads %08h before the event", k,
                         env.side_name[side], v));

    // the event, with STATUS and IRQ_STATUS of the side read back to back from then on
    irq_rise_at = 0;
    irq_watch_on = 1;
    fork
      irq_watch(side);
    join_none
    t_event = tb_cycle;
    tb_note($sformatf("case %0d: %s in link state %0d, %s", k, env.side_name[side], cases[k][1],
                      (cause == 0) ? "own LINK_EN cleared" :
                      (cause == 1) ? "LINK_EN of the peer cleared" : "reset of the peer"));
    // an own write goes ahead of the reads
    if (cause == 0) begin
      kd_apb_req w;
      w = new();
      w.write = 1;
      w.addr = REG_CTRL;
      w.wdata = 32'h0;
      w.strb = 4'hF;
      env.apb[side].q.push_back(w);
    end
    busy_trace(side, 300);
    if (cause == 1) env.apb[1-side].write(REG_CTRL, 32'h0);
    else if (cause == 2) begin
      env.reset_side(1 - side);
      env.cycles(20);
      env.rst_hold[1-side] = 0;
      env.cycles(2);
      env.apb[1-side].write(REG_IRQ_ENABLE, 32'h2);
      env.apb[1-side].write(REG_MODE_REQ, 32'h0);
      env.apb[1-side].write(REG_CTRL, 32'h1);
    end
    busy_wait_reads(side);
    irq_watch_on = 0;
    env.lane[side].sb_lose_count = 0;

    t_drain = 0;
    t_bit = 0;
    foreach (busy_reads[side][r]) begin
      if (busy_reads[side][r].addr == REG_STATUS) begin
        if (t_drain == 0 && int'(busy_reads[side][r].rdata[3:0]) == LS_DRAIN)
          t_drain = busy_reads[side][r].t_done;
      end else begin
        if (t_bit == 0 && busy_reads[side][r].rdata[1]) t_bit = busy_reads[side][r].t_done;
        if (expect_bit && t_drain != 0 && busy_reads[side][r].t_done >= t_drain + 2 &&
            !busy_reads[side][r].rdata[1]) begin
          tb_error($sformatf("case %0d: IRQ_STATUS of %s reads %08h @%0d, drain state read @%0d",
                             k, env.side_name[side], busy_reads[side][r].rdata,
                             busy_reads[side][r].t_done, t_drain));
          break;
        end
        // a later bring-up may reach o_link_up within the trace
        if (busy_reads[side][r].rdata[0] && (t_bit == 0 || busy_reads[side][r].t_done <= t_bit)) begin
          tb_error($sformatf("case %0d: IRQ_STATUS of %s reads %08h @%0d, link-up bit with no link-up",
                             k, env.side_name[side], busy_reads[side][r].rdata,
                             busy_reads[side][r].t_done));
          break;
        end
      end
    end
    $display("case %0d: event @%0d, drain state first read @%0d, link-down bit first read @%0d, o_irq @%0d",
             k, t_event, t_drain, t_bit, irq_rise_at);
    if (expect_bit) begin
      if (t_drain == 0 || t_bit == 0)
        tb_error($sformatf("case %0d: link-down from link state %0d of %s: drain read @%0d, IRQ_STATUS bit 1 read @%0d",
                           k, cases[k][1], env.side_name[side], t_drain, t_bit));
      else if (irq_rise_at == 0 || irq_rise_at > t_drain + 2)
        tb_error($sformatf("case %0d: o_irq of %s rose @%0d, drain state read @%0d", k,
                           env.side_name[side], irq_rise_at, t_drain));
    end else if (t_bit != 0)
      tb_error($sformatf("case %0d: bring-up of %s ended in link state %0d and set IRQ_STATUS bit 1 @%0d",
                         k, env.side_name[side], cases[k][1], t_bit));

    env.cycles(400);
    env.apb_write_both(REG_CTRL, 32'h1);
    env.wait_link(60000, $sformatf("case %0d: after the event", k));
    env.rearm_link_down(0);
    env.rearm_link_down(1);
    env.cycles(300);
    env.disrupt_bulk(0);
    check_resumed($sformatf("case %0d", k), 3000);
  end
  finish_traffic(0, 0, 0);
  corner_on = 0;
endtask

// AXI REQUESTS IN THE FIRST CYCLE OF LINK-UP
// The SLVERR answers of the link-down have ended, so an AW with its W beat and an AR presented in
// the cycle of the first flit are accepted or held, and either way carried to the peer and answered
// OKAY with the right data.
bit first_armed[2];
longint unsigned first_at[2];
kd_axi_req up_w[2];
kd_axi_req up_r[2];

task first_cycle_hook(int i);
  while (corner_on) begin
    @(posedge env.vif[i].clk);
    // outputs of this cycle have settled; the managers drive at 0.1
    #0.05;
    if (!first_armed[i] || !env.vif[i].rst_n) continue;
    if (env.vif[i].tx_flit_start) begin
      first_armed[i] = 0;
      first_at[i] = tb_cycle;
      env.mgr[i].wr_limit = int'(env.mgr[i].n_wr) + 1;
      env.mgr[i].rd_limit = int'(env.mgr[i].n_rd) + 1;
      env.mgr[i].wr_en = 1;
      env.mgr[i].rd_en = 1;
      env.mgr[i].stop = 0;
      env.mgr[i].aw_gap_pct = 0;
      env.mgr[i].ar_gap_pct = 0;
      env.mgr[i].w_gap_pct = 0;
      env.mgr[i].excl_pct = 0;
      // A peer whose link-down interrupt comes later can still finish an exclusive read after the
      // queue was cleared, and its exclusive write would be answered EXOKAY. Present a plain write.
      env.mgr[i].excl_next = {};
      // the manager has presented both requests by the middle of the cycle
      @(negedge env.vif[i].clk);
      up_w[i] = env.mgr[i].aw_cur;
      up_r[i] = env.mgr[i].ar_cur;
      if (up_w[i] == null || up_r[i] == null) begin
        // taken in this very cycle: they are the newest outstanding requests
        foreach (env.mgr[i].b_wait[id])
        foreach (env.mgr[i].b_wait[id][k])
        if (env.mgr[i].b_wait[id][k].t_issue == tb_cycle) up_w[i] = env.mgr[i].b_wait[id][k];
        foreach (env.mgr[i].r_wait[id])
        foreach (env.mgr[i].r_wait[id][k])
        if (env.mgr[i].r_wait[id][k].t_issue == tb_cycle) up_r[i] = env.mgr[i].r_wait[id][k];
      end
      if (!env.vif[i].tx_flit_start)
        tb_error($sformatf("%s: first flit seen at the clock edge @%0d is gone by mid-cycle",
                           env.side_name[i], first_at[i]));
    end
  end
endtask

task first_cycle_outcome(int i, int k);
  int n;
  string what;
  bit [63:0] a;
  byte unsigned written[bit [63:0]];
  what = $sformatf("case %0d, %s", k, env.side_name[i]);
  if (up_w[i] == null || up_r[i] == null) begin
    tb_error($sformatf("%s: AW or AR not presented in the cycle of the first flit @%0d", what,
                       first_at[i]));
    return;
  end
  n = 0;
  while (!(up_w[i].responded && up_r[i].responded) && n < 20000) begin
    env.cycles(1);
    n++;
  end
  $display("%s: first flit @%0d; AW presented then and taken @%0d (%s), AR taken @%0d (%s); B resp %0d, R resp %0d with %0d of %0d beats",
           what, first_at[i], up_w[i].t_issue, (up_w[i].t_issue == first_at[i]) ? "accepted" : "held",
           up_r[i].t_issue, (up_r[i].t_issue == first_at[i]) ? "accepted" : "held",
           up_w[i].resp_got, up_r[i].resp_got, up_r[i].r_got, int'(up_r[i].len) + 1);
  if (!up_w[i].responded || !up_r[i].responded) begin
    tb_error($sformatf("%s: requests presented in the first cycle of link-up not answered in %0d cycles",
                       what, n));
    return;
  end
  if (up_w[i].t_issue < first_at[i] || up_r[i].t_issue < first_at[i])
    tb_error($sformatf("%s: request taken before it was presented", what));
  if (up_w[i].resp_got != RESP_OKAY || !up_w[i].arrived)
    tb_error($sformatf("%s: write presented in the first cycle of link-up: resp %0d, reached the peer %0d, expected OKAY from the peer",
                       what, up_w[i].resp_got, up_w[i].arrived));
  if (up_r[i].resp_got != RESP_OKAY || !up_r[i].arrived || up_r[i].r_got != int'(up_r[i].len) + 1)
    tb_error($sformatf("%s: read presented in the first cycle of link-up: resp %0d, reached the peer %0d, %0d beats, expected OKAY from the peer",
                       what, up_r[i].resp_got, up_r[i].arrived, up_r[i].r_got));
  // the written bytes are in the peer's memory, a later beat to the same byte winning
  written.delete();
  for (int b = 0; b <= int'(up_w[i].len); b++) begin
    a = up_w[i].beat_addr(b) & ~64'h1F;
    for (int j = 0; j < 32; j++) if (up_w[i].wstrb[b][j]) written[a+64'(j)] = up_w[i].wdata[b][8*j+:8];
  end
  foreach (written[x]) begin
    if (!env.mem[1-i].mem.exists(x) || env.mem[1-i].mem[x] != written[x]) begin
      tb_error($sformatf("%s: byte %0h of the first-cycle write is not in the peer's memory", what, x));
      return;
    end
  end
endtask

task axi_up_first_cycle();
  int side;
  int n;
  int unsigned downs;
  corner_setup(8);
  env.bring_up(0, 0);
  env.track_link_down();
  traffic(1, 1, 1, 1);
  set_ll_rate(10);
  for (int i = 0; i < 2; i++)
    fork
      automatic int s = i;
      first_cycle_hook(s);
    join_none
  env.cycles(3000);

  for (int k = 0; k < 4; k++) begin
    side = k % 2;
    // requests are open at the link-down and get SLVERR; none is presented while the link is down
    tb_note($sformatf("case %0d: LINK_EN of %s cleared under AXI traffic", k, env.side_name[side]));
    downs = env.n_downs[side];
    env.apb[side].write(REG_CTRL, 32'h0);
    corner_wait_down(side, downs, 2000, $sformatf("case %0d", k));
    for (int i = 0; i < 2; i++) env.mgr[i].excl_next = {};
    for (int i = 0; i < 2; i++) begin
      env.mgr[i].wr_en = 0;
      env.mgr[i].rd_en = 0;
    end
    n = 0;
    while ((env.mgr[0].outstanding() != 0 || env.mgr[1].outstanding() != 0) && n < 20000) begin
      env.cycles(1);
      n++;
    end
    if (env.mgr[0].outstanding() != 0 || env.mgr[1].outstanding() != 0) begin
      tb_error($sformatf("case %0d: requests of the link-down still open after %0d cycles", k, n));
      env.status();
      return;
    end
    for (int i = 0; i < 2; i++) begin
      if (!env.is_down[i])
        tb_error($sformatf("case %0d: %s up again before the SLVERR answers ended", k,
                           env.side_name[i]));
      first_armed[i] = 1;
      up_w[i] = null;
      up_r[i] = null;
    end
    $display("case %0d: SLVERR answers ended %0d cycles after the link-down (A %0d, B %0d cut requests so far)",
             k, n, env.mgr[0].n_cut_done, env.mgr[1].n_cut_done);
    env.cycles(500);
    env.apb[side].write(REG_CTRL, 32'h1);
    env.wait_link(60000, $sformatf("case %0d", k));
    env.rearm_link_down(0);
    env.rearm_link_down(1);
    for (int i = 0; i < 2; i++) first_cycle_outcome(i, k);
    for (int i = 0; i < 2; i++) begin
      env.mgr[i].wr_limit = -1;
      env.mgr[i].rd_limit = -1;
    end
    traffic(1, 1, 1, 1);
    check_resumed($sformatf("case %0d", k), 3000);
  end
  finish_traffic(0, 0, 0);
  report_down_outcome();
  corner_on = 0;
endtask

// REPAIR THAT MEETS A RETRAIN
// Lane k of A's transmitter takes one corrupted word per flit, so B counts corrected symbols on it
// and sends REPAIR. A retrain is forced at a chosen point of that request. Afterwards the spare that
// B reads must carry the logical lane it names at A's pins, and a clean window must show no
// corrected or failed flit, so neither end acts on a repair the other did not grant.
bit repair_err_on;
int repair_lane;

task repair_errors();
  while (corner_on) begin
    @(posedge env.vif[0].clk);
    #0.3;
    env.lane[0].stuck_value = rng.word();
    env.lane[0].stuck_lane = (repair_err_on && env.vif[0].link_up && tb_cycle % 4 == 1) ?
        repair_lane : -1;
  end
endtask

// B's spare entries against the words on A's spare transmit lanes
task repair_map_check(string what);
  bit [31:0] ls;
  bit [31:0] lsa;
  int l[2];
  bit valid[2];
  int bad;
  int seen;
  env.apb[1].read(REG_LANE_STATUS, ls);
  env.apb[0].read(REG_LANE_STATUS, lsa);
  valid[0] = ls[24];
  l[0] = int'(ls[23:20]);
  valid[1] = ls[29];
  l[1] = int'(ls[28:25]);
  $display("%s: LANE_STATUS of B %08h, of A %08h", what, ls, lsa);
  for (int s = 0; s < 2; s++) begin
    if (!valid[s]) continue;
    bad = 0;
    seen = 0;
    for (int c = 0; c < 64; c++) begin
      @(negedge env.vif[0].clk);
      // a logical lane whose own lane was retired no longer goes out there
      if (env.vif[0].phy_tx_data[l[s]] == 0) continue;
      seen++;
      if (env.vif[0].phy_tx_data[16+s] != env.vif[0].phy_tx_data[l[s]]) bad++;
    end
    if (bad != 0)
      tb_error($sformatf("%s: B reads logical lane %0d from A's spare lane %0d, which differs from it in %0d of %0d cycles",
                         what, l[s], 16 + s, bad, seen));
  end
endtask

// The repair either moved the lane before the retrain cut it, so the lane is retired and read from
// a spare, or was dropped: no lane moved or retired. A refusal for a peer that is not up, or no
// acknowledge before the cut, allows only the second. Counts start again at the lock step, so no
// REPAIR follows the retrain with the errors off.
task repair_outcome(string what, int req, longint unsigned t_cut);
  bit [31:0] ls;
  int ack;
  int phys;
  bit [7:0] answer;
  bit moved;
  ack = -1;
  foreach (corner_sb_log[k])
  if (ack < 0 && corner_sb_log[k].side == 1 && corner_sb_log[k].rx &&
      corner_sb_log[k].b[0] == (SB_REPAIR | SB_ACK) && corner_sb_log[k].b[1] == corner_sb_log[req].b[1] &&
      corner_sb_log[k].t_start > corner_sb_log[req].t_start)
    ack = k;
  answer = (ack >= 0) ? corner_sb_log[ack].b[2] : 8'h0;
  env.apb[1].read(REG_LANE_STATUS, ls);
  phys = env.lane[0].reversed ? 17 - repair_lane : repair_lane;
  moved = ls[24] || ls[29] || ls[17:0] != 0;
  $display("%s: REPAIR of lane %0d, acknowledge %s%02h @%0d, retrain seen @%0d; LANE_STATUS of B %08h",
           what, repair_lane, (ack < 0) ? "none " : "", answer,
           (ack < 0) ? 0 : corner_sb_log[ack].t_end, t_cut, ls);
  if (moved) begin
    if (ls[17:0] != (18'h1 << phys) || !((ls[24] && int'(ls[23:20]) == repair_lane) ||
                                          (ls[29] && int'(ls[28:25]) == repair_lane)) ||
        (ls[24] && ls[29]))
      tb_error($sformatf("%s: LANE_STATUS of B %08h, only logical lane %0d on physical lane %0d may move",
                         what, ls, repair_lane, phys));
    if (ack < 0 || corner_sb_log[ack].t_end >= t_cut || !answer[0] || answer[2])
      tb_error($sformatf("%s: B moved lane %0d without an accepting acknowledge before the retrain (%02h)",
                         what, repair_lane, answer));
  end
  if (ack >= 0 && answer[2] && answer[0])
    tb_error($sformatf("%s: REPAIR acknowledge %02h both accepts and refuses", what, answer));
  if (corner_sb_find(1, 0, SB_REPAIR, t_cut) >= 0)
    tb_error($sformatf("%s: B sent REPAIR after the retrain with no errors injected", what));
endtask

task repair_in_retrain();
  bit [31:0] v0[2];
  bit [31:0] v1[2];
  bit [31:0] crc0;
  bit [31:0] crc1;
  bit [31:0] ls;
  int req;
  int idx;
  int at;
  int n;
  int unsigned downs[2];
  longint unsigned t_cut;
  string what;
  corner_setup(CORNER_SB_DLY);
  env.bring_up(1, 0);
  env.track_link_down();
  traffic(1, 1, 1, 1);
  set_ll_rate(10);
  fork
    repair_errors();
  join_none
  env.cycles(2000);

  for (int k = 0; k < 4; k++) begin
    what = $sformatf("case %0d", k);
    repair_lane = rng.below(16);
    downs[0] = env.n_downs[0];
    downs[1] = env.n_downs[1];
    env.apb_write_both(REG_REPAIR_THRESH, 300);
    env.ll_force_relax[0] = 1;
    tb_note($sformatf("%s: errors on transmit lane %0d of A", what, repair_lane));
    repair_err_on = 1;
    corner_sb_wait(1, 0, SB_REPAIR, tb_cycle, 20000, req);
    if (req < 0) begin
      tb_error($sformatf("%s: no REPAIR from B after errors on lane %0d", what, repair_lane));
      repair_err_on = 0;
      return;
    end

    // the retrain lands at a different point of the request in each case
    case (k)
      0: begin
        tb_note($sformatf("%s: CTRL.RETRAIN of B while REPAIR travels to A", what));
        env.apb[1].write(REG_CTRL, 32'h3);
      end
      1: begin
        corner_sb_wait(0, 1, SB_REPAIR, corner_sb_log[req].t_start, 2000, idx);
        tb_note($sformatf("%s: CTRL.RETRAIN of A as REPAIR arrives", what));
        env.apb[0].write(REG_CTRL, 32'h3);
      end
      2: begin
        corner_sb_wait(1, 1, SB_REPAIR | SB_ACK, corner_sb_log[req].t_start, 2000, idx);
        if (idx >= 0) begin
          tb_note($sformatf("%s: CTRL.RETRAIN of B as the REPAIR acknowledge arrives (%02h)", what,
                            corner_sb_log[idx].b[2]));
        end else tb_note($sformatf("%s: no acknowledge of REPAIR, CTRL.RETRAIN of B", what));
        env.apb[1].write(REG_CTRL, 32'h3);
      end
      default: begin
        // the acknowledge needs two sideband delays, so the retrain cuts the repair before it moves
        // a lane; the lane model cannot follow a lane retired by a retrain
        at = rng.range(0, CORNER_SB_DLY);
        env.cycles(at);
        tb_note($sformatf("%s: lanes A>B slip by one cycle %0d cycles after REPAIR left B", what, at));
        env.lane[0].slip += 1;
        env.ll_sb[0].chan_delay = env.lane[0].chan_delay();
      end
    endcase
    repair_err_on = 0;

    // the retrain lowers o_link_up at both and brings the link up again without a link-down; the
    // requester B acts on an acknowledge only until its own o_link_up falls
    n = 0;
    t_cut = 0;
    while ((env.vif[0].link_up || env.vif[1].link_up) && n < 2000) begin
      if (t_cut == 0 && !env.vif[1].link_up) t_cut = tb_cycle;
      env.cycles(1);
      n++;
    end
    if (t_cut == 0) t_cut = tb_cycle;
    if (env.vif[0].link_up || env.vif[1].link_up)
      tb_error($sformatf("%s: no retrain at both within %0d cycles", what, n));
    env.wait_link(16384 + 2000, what);
    env.cycles(2500);
    corner_settle(what, 20000);
    env.ll_force_relax[0] = 0;
    env.check_modes(1, 0, what);
    repair_outcome(what, req, t_cut);

    // a clean window: no corrected symbol and no failed flit from A to B
    repair_map_check(what);
    env.apb[1].read(REG_CNT_CORRECTED, v0[0]);
    env.apb[1].read(REG_CNT_UNCORR, v0[1]);
    env.apb[1].read(REG_CNT_CRC_FAIL, crc0);
    env.cycles(3000);
    env.apb[1].read(REG_CNT_CORRECTED, v1[0]);
    env.apb[1].read(REG_CNT_UNCORR, v1[1]);
    env.apb[1].read(REG_CNT_CRC_FAIL, crc1);
    $display("%s: clean window at B: %0d corrected symbols, %0d uncorrectable, %0d CRC failures",
             what, v1[0] - v0[0], v1[1] - v0[1], crc1 - crc0);
    if (v1[0] != v0[0] || v1[1] != v0[1] || crc1 != crc0)
      tb_error($sformatf("%s: lanes of A and B disagree after the retrain: %0d corrected, %0d uncorrectable, %0d CRC failures with no errors injected",
                         what, v1[0] - v0[0], v1[1] - v0[1], crc1 - crc0));
    check_resumed(what, 2000);
    for (int i = 0; i < 2; i++)
      if (env.n_downs[i] != downs[i])
        tb_error($sformatf("%s: %s took the link down", what, env.side_name[i]));

    // a new bring-up clears retired lanes and frees the spares for the next case
    if (k < 3) begin
      env.apb_write_both(REG_REPAIR_THRESH, 0);
      env.disrupt_bulk(1);
      env.apb[0].write(REG_CTRL, 32'h0);
      corner_wait_down(0, downs[0], 2000, what);
      corner_wait_down(1, downs[1], 4000, what);
      env.cycles(300);
      env.apb[0].write(REG_CTRL, 32'h1);
      env.wait_link(60000, $sformatf("%s: bring-up", what));
      env.rearm_link_down(0);
      env.rearm_link_down(1);
      env.cycles(300);
      env.disrupt_bulk(0);
      env.apb[1].read(REG_LANE_STATUS, ls);
      if (ls[24] || ls[29] || ls[17:0] != 0)
        tb_error($sformatf("%s: LANE_STATUS of B %08h after a new bring-up", what, ls));
      env.cycles(1000);
    end
  end
  finish_traffic(0, 0, 0);
  corner_on = 0;
endtask

// WRR SERVICE AND SHARES
// Flits from A are read at A's pins (FEC off, x16) and the data words of every bulk segment are
// counted by class. A class that starts to compete is timed from its first input handshake to
// its first segment at the pins and to its first beat out of B.
// Flit slots within which a class that starts to compete is placed: 2 plus, over the other
// competing classes, ceil(64 w / B) + 2 for weight w. B is the fewest bulk words that an x16 flit
// without an LL message gives the turn holder, 49 in every FEC mode.
localparam int WRR_HOLDER_WORDS = 49;

function int wrr_bound(int c, int classes[$], int weights[8]);
  int b;
  b = 2;
  foreach (classes[k])
    if (classes[k] != c) b += (64 * weights[classes[k]] + WRR_HOLDER_WORDS - 1) / WRR_HOLDER_WORDS + 2;
  return b;
endfunction

longint unsigned wrr_words[8];
longint unsigned wrr_first_seg[8];
bit wrr_arm[8];
int unsigned wrr_payload;

task wrr_watch();
  bit [17:0][31:0] cyc[8];
  int n;
  kd_flit f;
  kd_seg_t segs[$];
  string err;
  longint unsigned t0;
  n = -1;
  f = new();
  while (corner_on) begin
    @(negedge env.vif[0].clk);
    if (env.vif[0].tx_flit_start) begin
      n = 0;
      t0 = tb_cycle;
    end
    if (n < 0) continue;
    cyc[n] = env.vif[0].phy_tx_data;
    n++;
    if (n < 4) continue;
    n = -1;
    flit_assemble(f, cyc, 0);
    f.fec = 0;
    if (!is_payload_type(f.ftype())) continue;
    if (!f.parse(segs, err)) continue;
    wrr_payload++;
    foreach (segs[k]) begin
      if (segs[k].kind < 8) continue;
      wrr_words[segs[k].kind-8] += longint'(segs[k].dwords);
      if (wrr_arm[segs[k].kind-8]) begin
        wrr_arm[segs[k].kind-8] = 0;
        wrr_first_seg[segs[k].kind-8] = t0;
      end
    end
  end
endtask

// First input handshake of a class at A and first output beat at B
task wrr_join(int c, string what, output int slots);
  longint unsigned t_in;
  longint unsigned t_out;
  int n;
  t_in = 0;
  t_out = 0;
  wrr_arm[c] = 1;
  n = 0;
  while ((t_in == 0 || t_out == 0 || wrr_arm[c]) && n < 20000) begin
    @(negedge env.vif[0].clk);
    n++;
    if (t_in == 0 && ((c == 0 && env.vif[0].s_awvalid && env.vif[0].s_awready) ||
                      (c == 2 && env.vif[0].m_rvalid && env.vif[0].m_rready)))
      t_in = tb_cycle;
    if (t_out == 0 && ((c == 0 && env.vif[1].m_awvalid) || (c == 2 && env.vif[1].s_rvalid)))
      t_out = tb_cycle;
  end
  slots = -1;
  if (t_in == 0 || t_out == 0 || wrr_arm[c]) begin
    tb_error($sformatf("%s: class %0d never reached B (in @%0d, out @%0d)", what, c, t_in, t_out));
    return;
  end
  slots = (int'(wrr_first_seg[c]) - int'(t_in) + 3) / 4;
  $display("%s: class %0d taken @%0d, first segment at A's pins @%0d (%0d cycles, %0d flit slots), first beat out of B @%0d (%0d cycles)",
           what, c, t_in, wrr_first_seg[c], int'(wrr_first_seg[c]) - int'(t_in), slots, t_out,
           int'(t_out) - int'(t_in));
endtask

// Words per class over a window, against weight shares of the competing classes
task wrr_window(int cycles, int classes[$], int weights[8], string what);
  longint unsigned w0[8];
  longint unsigned total;
  real share;
  real target;
  int wsum;
  int replays;
  foreach (w0[c]) w0[c] = wrr_words[c];
  replays = env.lane[0].n_replays;
  env.cycles(cycles);
  total = 0;
  foreach (w0[c]) total += wrr_words[c] - w0[c];
  wsum = 0;
  foreach (classes[k]) wsum += weights[classes[k]];
  if (env.lane[0].n_replays != replays)
    tb_error($sformatf("%s: %0d replays in the window", what, env.lane[0].n_replays - replays));
  foreach (w0[c]) begin
    share = (total == 0) ? 0.0 : real'(wrr_words[c] - w0[c]) / real'(total);
    target = 0.0;
    foreach (classes[k]) if (classes[k] == c) target = real'(weights[c]) / real'(wsum);
    if (target == 0.0 && wrr_words[c] == w0[c]) continue;
    $display("RESULT %s_class%0d share %0.3f target %0.3f (ratio %0.3f, range 0.9 to 1.1)", what,
             c, share, target, (target > 0.0) ? share / target : 0.0);
    if (target == 0.0) tb_error($sformatf("%s: class %0d got words without competing", what, c));
    else if (share < 0.9 * target || share > 1.1 * target)
      tb_error($sformatf("%s: class %0d share %0.3f, target %0.3f", what, c, share, target));
  end
  $display("%s: %0d data words in %0d cycles (%0.2f per cycle)", what, total, cycles,
           real'(total) / real'(cycles));
endtask

task wrr_return();
  int weights[8];
  int slots[2];
  int bound[2];
  bit [31:0] wrr;
  setup(0);
  // class 0 weight 1, class 2 weight 2, stream channel 0 (class 4) weight 4
  weights = '{1, 1, 2, 1, 4, 1, 1, 1};
  wrr = 0;
  foreach (weights[c]) wrr[4*c+:4] = 4'(weights[c]);
  env.bring_up(0, 0);
  env.apb_write_both(REG_WRR, wrr);
  corner_on = 1;
  fork
    wrr_watch();
  join_none

  // stream channel 0 of A alone, saturated
  traffic(1, 1, 0, 1);
  for (int i = 0; i < 2; i++) begin
    env.mgr[i].wr_en = 0;
    env.mgr[i].rd_en = 0;
  end
  env.src[1].en = 0;
  env.src[0].dest_mask = 1;
  env.src[0].len_min = 1024;
  env.src[0].len_max = 1024;
  // the bound holds for competitors that send messages of 256 bytes or more
  env.mgr[0].min_bytes = 256;
  env.mgr[1].min_bytes = 256;
  env.cycles(20000);
  wrr_window(2000, '{4}, weights, "wrr_alone");

  // AXI writes of A join the saturated stream
  env.mgr[0].wr_en = 1;
  env.mgr[0].excl_pct = 0;
  wrr_join(0, "wrr_return", slots[0]);
  env.cycles(2000);
  wrr_window(30000, '{0, 4}, weights, "wrr_return");

  // AXI read data from A's memory starts beside both
  env.mgr[1].rd_en = 1;
  env.mgr[1].excl_pct = 0;
  wrr_join(2, "wrr_join", slots[1]);
  env.cycles(2000);
  wrr_window(30000, '{0, 2, 4}, weights, "wrr_join");

  bound[0] = wrr_bound(0, '{0, 4}, weights);
  bound[1] = wrr_bound(2, '{0, 2, 4}, weights);
  for (int k = 0; k < 2; k++) begin
    $display("RESULT wrr_service_class%0d %0d flit slots from the first handshake, bound %0d",
             k ? 2 : 0, slots[k], bound[k]);
    if (slots[k] > bound[k])
      tb_error($sformatf("class %0d first placed %0d flit slots after its first handshake, bound %0d",
                         k ? 2 : 0, slots[k], bound[k]));
  end
  finish_traffic(0, 0, 0);
  corner_on = 0;
endtask
