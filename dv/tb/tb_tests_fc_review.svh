// FINAL COPIES AND THE LL OUTPUT
// Final copies owed by every message across width switches, hidden and spurious messages beside them,
// LL input while the peer is still aligning, and bulk across a bring-up in which one transmitter
// starts a resend period before the other; included in kd_tests
task run_fc_review(string name, output bit found);
  found = 1;
  case (name)
    "fc_switch_x8_x16": fc_switch(1);
    "fc_switch_x16_x8": fc_switch(0);
    "fc_hidden_x16": fc_hidden(0);
    "fc_hidden_x8": fc_hidden(1);
    "retrain_peer_align": retrain_peer_align();
    "bringup_ready_lost": bringup_ready_lost();
    default: found = 0;
  endcase
endtask

localparam int FC_QUEUE_ENTRIES = 8;
localparam int FC_ROUND_TRIPS = 3;  // x8 to x16 and back, or the other way
localparam int FC_HIDDEN_CYCLES = 12000;

// HELPERS

function void fc_print_queue(string name);
  string line;
  for (int s = 0; s < 2; s++) begin
    line = "";
    for (int k = 0; k <= 16; k++) line = {line, $sformatf(" %0d:%0d", k, fc_hist[s][k])};
    $display("%s: final copy queue of %s, cycles at each occupancy%s", name, env.side_name[s], line);
  end
  $display("RESULT %s peak final copy queue occupancy A %0d (@%0d) B %0d (@%0d), %0d entries", name,
           fc_peak[0], fc_peak_at[0], fc_peak[1], fc_peak_at[1], FC_QUEUE_ENTRIES);
  if (!ll_probe_on) tb_error("the final copy queue cannot be probed in this build");
  for (int s = 0; s < 2; s++)
    if (fc_peak[s] > FC_QUEUE_ENTRIES)
      tb_error($sformatf("final copy queue of %s holds %0d entries", env.side_name[s], fc_peak[s]));
endfunction

// Every speculative copy resolved by one verdict, commits only from clean bytes, every message of a
// passing flit delivered exactly once, and no replay, retrain or link-down
task fc_common_checks(string name, bit [31:0] retrains[2]);
  bit [31:0] v[2];
  int rx;
  int n;
  kd_ll_sb sb;
  expect_no_replays(name);
  for (int d = 0; d < 2; d++) begin
    rx = 1 - d;
    sb = env.ll_sb[d];
    n = sb.check_exactly_once();
    $display(
        "RESULT %s %s: %0d copies, %0d resolved by one verdict, %0d commits, %0d final copies (%0d window), %0d hidden (%0d window), %0d spurious, %0d not delivered exactly once",
        name, sb.name, env.llm[rx].n_spec_seen, env.llm[rx].n_key_checked,
        sb.n_commit_clean + sb.n_commit_corr_other, sb.n_final, sb.n_final_win, sb.n_hidden,
        sb.n_hidden_win, sb.n_spurious, n);
    if (env.llm[rx].n_spec_seen == 0) tb_error($sformatf("%s: no LL copy", sb.name));
    if (env.llm[rx].n_spec_seen != env.llm[rx].n_key_checked)
      tb_error($sformatf("%s: %0d copies and %0d of them resolved by a verdict", sb.name,
                         env.llm[rx].n_spec_seen, env.llm[rx].n_key_checked));
    if (sb.n_commit_bad != 0)
      tb_error($sformatf("%s: %0d commits from flits that failed or were corrected in the copy's bytes",
                         sb.name, sb.n_commit_bad));
    if (sb.n_final == 0) tb_error($sformatf("%s: no final copy", sb.name));
  end
  check_no_fresh_aborts(name);
  read_both(REG_CNT_RETRAIN, v);
  for (int i = 0; i < 2; i++) begin
    if (v[i] != retrains[i])
      tb_error($sformatf("CNT_RETRAIN of %s moved by %0d", env.side_name[i], v[i] - retrains[i]));
    if (env.n_downs[i] != 0) tb_error($sformatf("%s took the link down", env.side_name[i]));
  end
endtask

// FINAL COPIES ACROSS WIDTH SWITCHES
// 16 parity, LL offered in every cycle on both adapters and bulk saturated both ways. Every flit gets
// 1 to t corrections in each codeword in beat 0 and, at x8, in beat 2, so every message has a
// speculative copy and owes a final copy. The width then switches to the other one and back, three
// round trips, under the same traffic.
task fc_switch(bit start_x8);
  string name;
  int width;
  int worst;
  bit [31:0] retrains[2];
  name = start_x8 ? "fc_switch_x8_x16" : "fc_switch_x16_x8";
  setup(0);
  env.bring_up(2, start_x8);
  env.track_link_down();
  read_both(REG_CNT_RETRAIN, retrains);
  for (int d = 0; d < 2; d++) begin
    env.ll_sb[d].keep_placed = 1;
    env.lane[d].ll_span_permille = 1000;
  end
  traffic(1, 1, 1, 1);
  set_ll_rate(100);
  env.set_errors(1);
  env.cycles(1000);
  fc_clear();
  width = start_x8;
  for (int k = 0; k < 2 * FC_ROUND_TRIPS; k++) begin
    env.cycles(rng.range(2000, 3000));
    width = 1 - width;
    request_switch(k % 2, 2, width);
    wait_switch(2, width, 40000);
    env.check_modes(2, width, name);
  end
  env.cycles(2000);
  fc_print_queue(name);
  finish_traffic(0, 1, 0);

  print_ll_hist();
  worst = worst_ll();
  $display("RESULT %s %0d cycles target 14", name, worst);
  if (worst > 14) tb_error($sformatf("LL latency %0d cycles exceeds 14", worst));
  for (int d = 0; d < 2; d++) begin
    $display("%s: %0d flits with corrections in the LL bytes, %0d with a window message",
             env.lane[d].name, env.lane[d].n_span_flits, env.lane[d].n_win);
    if (env.ll_sb[d].h_lat.n == 0) tb_error($sformatf("%s: no LL latency sample", env.ll_sb[d].name));
    if (env.lane[d].switches.size() != 2 * FC_ROUND_TRIPS)
      tb_error($sformatf("%s: %0d switches seen, expected %0d", env.lane[d].name,
                         env.lane[d].switches.size(), 2 * FC_ROUND_TRIPS));
    if (env.ll_sb[d].n_final_win == 0)
      tb_error($sformatf("%s: no final copy of a window message", env.ll_sb[d].name));
  end
  fc_common_checks(name, retrains);
endtask

// HIDDEN AND SPURIOUS MESSAGES BESIDE FINAL COPIES
// 16 parity, LL offered in every cycle and bulk saturated both ways. Every flit gets one symbol in
// message byte 0 of beat 0 (flit byte 8) and, at x8, of the window (flit byte 136), so every message
// owes a final copy. Every tenth flit also has its LL bit flipped, which hides a message or makes a
// spurious one, and at x8 its window header length changed, which hides a window message.
task fc_hidden(bit x8);
  string name;
  bit [31:0] retrains[2];
  name = x8 ? "fc_hidden_x8" : "fc_hidden_x16";
  setup(0);
  env.bring_up(2, x8);
  env.track_link_down();
  read_both(REG_CNT_RETRAIN, retrains);
  for (int d = 0; d < 2; d++) begin
    env.ll_sb[d].keep_placed = 1;
    env.lane[d].pin_bytes = {8};
    if (x8) env.lane[d].pin_bytes.push_back(136);
    env.lane[d].ll_flip_every = 10;
  end
  traffic(1, 1, 1, 1);
  set_ll_rate(100);
  env.set_errors(1);
  env.cycles(500);
  fc_clear();
  env.cycles(FC_HIDDEN_CYCLES);
  fc_print_queue(name);
  finish_traffic(0, 1, 0);
  for (int d = 0; d < 2; d++) begin
    $display("%s: %0d LL bits flipped, %0d of them set in a flit without a message", env.lane[d].name,
             env.lane[d].n_ll_flips, env.lane[d].n_ll_sets);
    if (env.ll_sb[d].n_hidden == 0)
      tb_error($sformatf("%s: no hidden message", env.ll_sb[d].name));
    if (x8 && env.ll_sb[d].n_final_win == 0)
      tb_error($sformatf("%s: no final copy of a window message", env.ll_sb[d].name));
  end
  fc_common_checks(name, retrains);
endtask

// LL INPUT WHILE THE PEER ALIGNS
// B's READY is lost, so B sends flits for one resend period before A does. A's o_link_up rises with
// A's first flit, and B aligns until that flit reaches it. In that window A's firmware writes
// CTRL.RETRAIN, in the first bring-up, in a bring-up after a link-down and in six retrains that A
// started, at offsets of 0 to 35 cycles after A came up that the seed draws. PHY_DLY is 32 to widen
// the window. LL is
// offered in every cycle on both adapters throughout, with no bulk traffic (bulk across such a
// bring-up is bringup_ready_lost), and every handshake, flit start, copy and verdict at the ports is
// kept for the checks at the end.
localparam bit [7:0] SB_READY = 8'h77;

typedef struct {
  longint unsigned t;
  bit [31:0] key;
} peer_take_t;

typedef struct {
  longint unsigned t;
  bit [31:0] key;
  int index;
  bit is_final;
} peer_copy_t;

typedef struct {
  longint unsigned t;
  int index;
  bit commit;
  int reason;
} peer_verdict_t;

bit peer_on;
longint unsigned peer_starts[2][$];  // flit starts at each adapter's transmit pins
peer_take_t peer_takes[2][$];  // LL handshakes
peer_take_t peer_sent[2][$];  // LL messages in beat 0 at the transmit pins
peer_copy_t peer_copies[2][$];  // copies at each adapter's LL output
peer_verdict_t peer_verdicts[2][$];
longint unsigned peer_falls[2][$];  // cycles in which o_link_up fell
longint unsigned peer_rises[2][$];

// Tag, length and message bytes of one message
function bit [31:0] peer_key(bit [7:0] tag, int len, byte unsigned data[56]);
  bit [31:0] c;
  c = '1;
  c = kd_crc32::step(c, tag);
  c = kd_crc32::step(c, byte'(len));
  for (int k = 0; k < len && k < 56; k++) c = kd_crc32::step(c, data[k]);
  return ~c;
endfunction

task peer_watch();
  bit up_prev[2];
  bit open[2];
  peer_copy_t cur[2];
  int len[2];
  bit [7:0] tag[2];
  byte unsigned data[2][56];
  byte unsigned msg[56];
  bit [17:0][31:0] lanes;
  bit [31:0] desc;
  peer_take_t take;
  peer_verdict_t v;
  bit [255:0] beat;
  while (peer_on) begin
    @(negedge env.vif[0].clk);
    for (int s = 0; s < 2; s++) begin
      if (!env.vif[s].rst_n) begin
        open[s] = 0;
        continue;
      end
      if (up_prev[s] && !env.vif[s].link_up) peer_falls[s].push_back(tb_cycle);
      if (!up_prev[s] && env.vif[s].link_up) peer_rises[s].push_back(tb_cycle);
      up_prev[s] = env.vif[s].link_up;

      // beat 0 of an x16 flit lies on lanes 0 to 15 in the cycle of its start
      if (env.vif[s].tx_flit_start) begin
        peer_starts[s].push_back(tb_cycle);
        lanes = env.vif[s].phy_tx_data;
        desc  = lanes[1];
        if (lanes[0][2] && lanes[0][1:0] != 2'(FT_CONTROL)) begin
          for (int k = 0; k < 56; k++) msg[k] = lanes[(8+k)/4][8*((8+k)%4)+:8];
          take.t   = tb_cycle;
          take.key = peer_key(desc[7:0], int'(desc[13:8]), msg);
          peer_sent[s].push_back(take);
        end
      end

      if (env.vif[s].ll_valid && env.vif[s].ll_ready) begin
        for (int k = 0; k < 56; k++) msg[k] = env.vif[s].ll_data[8*k+:8];
        take.t   = tb_cycle;
        take.key = peer_key(env.vif[s].ll_tag, int'(env.vif[s].ll_len), msg);
        peer_takes[s].push_back(take);
      end

      // the LL monitor checks the pairing of the beats, so only whole copies are kept here
      if (env.vif[s].llo_valid) begin
        beat = env.vif[s].llo_data;
        if (!env.vif[s].llo_last) begin
          open[s] = 1;
          cur[s].t = tb_cycle;
          cur[s].index = int'(env.vif[s].llo_index);
          cur[s].is_final = env.vif[s].llo_final;
          tag[s] = env.vif[s].llo_tag;
          len[s] = int'(env.vif[s].llo_len);
          for (int k = 0; k < 32; k++) data[s][k] = beat[8*k+:8];
        end else if (open[s]) begin
          for (int k = 0; k < 24; k++) data[s][32+k] = beat[8*k+:8];
          for (int k = 0; k < 56; k++) msg[k] = data[s][k];
          cur[s].key = peer_key(tag[s], len[s], msg);
          peer_copies[s].push_back(cur[s]);
          open[s] = 0;
        end
      end else open[s] = 0;

      if (env.vif[s].llv_valid) begin
        v.t = tb_cycle;
        v.index = int'(env.vif[s].llv_index);
        v.commit = env.vif[s].llv_commit;
        v.reason = int'(env.vif[s].llv_reason);
        peer_verdicts[s].push_back(v);
      end
      if (env.vif[s].llv2_valid) begin
        v.t = tb_cycle;
        v.index = int'(env.vif[s].llv2_index);
        v.commit = env.vif[s].llv2_commit;
        v.reason = int'(env.vif[s].llv2_reason);
        peer_verdicts[s].push_back(v);
      end
    end
  end
endtask

// The adapter's o_link_up was low in cycle t, or fell after cycle from and by t
function bit peer_down_in(int s, longint unsigned from, longint unsigned t);
  longint unsigned rise;
  longint unsigned fall;
  rise = 0;
  fall = 0;
  foreach (peer_rises[s][i]) if (peer_rises[s][i] <= t) rise = peer_rises[s][i];
  foreach (peer_falls[s][i]) begin
    if (peer_falls[s][i] > from && peer_falls[s][i] <= t) return 1;
    if (peer_falls[s][i] <= t) fall = peer_falls[s][i];
  end
  return rise == 0 || fall >= rise;
endfunction

// The adapter's o_link_up fell after cycle from and by cycle t
function bit peer_fell_in(int s, longint unsigned from, longint unsigned t);
  foreach (peer_falls[s][i]) if (peer_falls[s][i] > from && peer_falls[s][i] <= t) return 1;
  return 0;
endfunction

// A flit start of side s between lo and hi
function bit peer_start_in(int s, longint unsigned lo, longint unsigned hi);
  int a;
  a = peer_start_at(s, lo);
  return a < peer_starts[s].size() && peer_starts[s][a] <= hi;
endfunction

// Index of the first flit start of side s at or after cycle t, or the number of starts
function int peer_start_at(int s, longint unsigned t);
  int a;
  int b;
  int m;
  a = 0;
  b = peer_starts[s].size();
  while (a < b) begin
    m = (a + b) / 2;
    if (peer_starts[s][m] < t) a = m + 1;
    else b = m;
  end
  return a;
endfunction

// First flit start of the run of back-to-back flits that holds the start with index i
function longint unsigned peer_run_start(int s, int i);
  while (i > 0 && peer_starts[s][i] - peer_starts[s][i-1] == 4) i--;
  return peer_starts[s][i];
endfunction

// A read whose access phase is aimed at a cycle
task aimed_read(int i, bit [11:0] addr, longint unsigned t_access, output bit [31:0] data);
  kd_apb_req r;
  r = new();
  r.addr = addr;
  while (tb_cycle + 2 < t_access) @(negedge env.vif[0].clk);
  env.apb[i].q.push_back(r);
  while (!r.done) env.cycles(1);
  data = r.rdata;
endtask

// Waits for the cycle in which A's o_link_up rises while B's is low, and aims the access phase of
// the write offset + 2 cycles after it, with a read of B's STATUS in the same cycle
task peer_round(string what, int offset, int timeout, ref int reached);
  bit [31:0] st;
  longint unsigned t_up;
  longint unsigned t_access;
  longint unsigned t_done;
  bit a_up;
  bit b_up;
  int n;
  n = 0;
  while (!(env.vif[0].link_up && !env.vif[1].link_up) && n < timeout) begin
    @(negedge env.vif[0].clk);
    n++;
  end
  if (!(env.vif[0].link_up && !env.vif[1].link_up)) begin
    tb_error($sformatf("%s: A never up while B was not (A %0d, B %0d)", what, env.vif[0].link_up,
                       env.vif[1].link_up));
    return;
  end
  t_up = tb_cycle;
  t_access = t_up + 2 + longint'(offset);
  fork
    aimed_write(0, REG_CTRL, 32'h3, t_access, t_done);
    aimed_read(1, REG_STATUS, t_access, st);
  join
  a_up = !peer_down_in(0, t_access, t_access);
  b_up = !peer_down_in(1, t_access, t_access);
  if (a_up && !b_up) reached++;
  tb_note($sformatf("%s: A up @%0d, CTRL.RETRAIN of A with its access phase @%0d, then A's link %0s, B's link %0s in link state %0d, A sending flits %0d",
                    what, t_up, t_access, a_up ? "up" : "down", b_up ? "up" : "down", st[3:0],
                    peer_start_in(0, t_access - 3, t_access)));
endtask

// Both adapters up again, through a link-down if the round ends in one
task peer_settle(string what, ref int unsigned downs[2]);
  env.wait_link(60000, what);
  for (int i = 0; i < 2; i++)
    if (env.n_downs[i] != downs[i]) begin
      tb_note($sformatf("%s: %s took the link down", what, env.side_name[i]));
      env.rearm_link_down(i);
      downs[i] = env.n_downs[i];
    end
  env.cycles(rng.range(1200, 1800));
endtask

// Handshakes only while the adapter sends flits: a flit start at its pins in the slot before the
// handshake or within UP_EDGE cycles after it
function int peer_check_takes();
  int bad;
  bad = 0;
  for (int s = 0; s < 2; s++)
    foreach (peer_takes[s][i]) begin
      if (peer_start_in(s, peer_takes[s][i].t - 3, peer_takes[s][i].t + UP_EDGE)) continue;
      bad++;
      if (bad <= 10)
        tb_error($sformatf("%s: LL handshake @%0d while its transmitter sends no flits (o_link_up %0s)",
                           env.side_name[s], peer_takes[s][i].t,
                           peer_down_in(s, peer_takes[s][i].t, peer_takes[s][i].t) ? "low" : "high"));
    end
  return bad;
endfunction

// Every accepted message is delivered once within 14 cycles, or it is not delivered and its one copy
// gets one poison, or it has no copy because it never reached a receiver that took it. In the last
// case either its beat 0 reached the pins and the peer's o_link_up fell after the first flit of that
// run of flits reached the peer and before the copy was due (the peer aborted while the run was on
// its way), or its beat 0 never reached the pins and the sender stopped sending flits within 12
// cycles of the handshake (8 to the pins and one slot).
function void peer_check_messages(int d, output int n_delivered, output int n_aborted,
                                  output int n_lost_sender, output int n_lost_receiver,
                                  output int n_late, output int worst);
  int r;
  int chan;
  int n_copies;
  int n_verdicts;
  int n_deliver;
  int lat;
  int bad;
  bit poison_only;
  longint unsigned t_pins;
  peer_take_t m;
  int copies_of[bit [31:0]][$];
  longint unsigned sent_at[bit [31:0]][$];
  int verdicts_of[16][$];
  r = 1 - d;
  chan = env.lane[d].chan_delay();
  foreach (peer_copies[r][c]) copies_of[peer_copies[r][c].key].push_back(c);
  foreach (peer_sent[d][i]) sent_at[peer_sent[d][i].key].push_back(peer_sent[d][i].t);
  foreach (peer_verdicts[r][k]) verdicts_of[peer_verdicts[r][k].index].push_back(k);
  n_delivered = 0;
  n_aborted = 0;
  n_lost_sender = 0;
  n_lost_receiver = 0;
  n_late = 0;
  worst = 0;
  bad = 0;
  foreach (peer_takes[d][i]) begin
    m = peer_takes[d][i];
    t_pins = 0;
    n_copies = 0;
    n_verdicts = 0;
    n_deliver = 0;
    poison_only = 1;
    lat = -1;
    if (copies_of.exists(m.key))
      foreach (copies_of[m.key][j]) begin
        peer_copy_t c;
        c = peer_copies[r][copies_of[m.key][j]];
        if (c.t <= m.t) continue;
        if (c.is_final) begin
          n_deliver++;
          continue;
        end
        n_copies++;
        if (lat < 0) lat = int'(c.t - m.t) - chan;
        // the verdict of a copy is the first one with its index after it
        foreach (verdicts_of[c.index][k]) begin
          peer_verdict_t v;
          v = peer_verdicts[r][verdicts_of[c.index][k]];
          if (v.t <= c.t) continue;
          n_verdicts++;
          if (v.commit) begin
            n_deliver++;
            poison_only = 0;
          end
          break;
        end
      end
    if (n_deliver == 1 && n_copies <= 1) begin
      n_delivered++;
      if (lat > worst) worst = lat;
      if (lat > 14) begin
        n_late++;
        bad++;
        if (bad <= 10)
          tb_error($sformatf(
                   "%s: LL message taken @%0d delivered with latency %0d cycles, the sender's next flit @%0d",
                   env.ll_sb[d].name, m.t, lat,
                   (peer_start_at(d, m.t + 1) < peer_starts[d].size()) ?
                       peer_starts[d][peer_start_at(d, m.t + 1)] : 0));
      end
      continue;
    end
    if (n_deliver == 0 && n_copies == 1 && n_verdicts == 1 && poison_only) begin
      n_aborted++;
      continue;
    end
    if (n_deliver == 0 && n_copies == 0) begin
      if (sent_at.exists(m.key))
        foreach (sent_at[m.key][j])
          if (t_pins == 0 && sent_at[m.key][j] > m.t) t_pins = sent_at[m.key][j];
      if (t_pins != 0 &&
          peer_fell_in(r, peer_run_start(d, peer_start_at(d, t_pins)) + longint'(chan),
                       t_pins + longint'(chan) + 8)) begin
        n_lost_receiver++;
        continue;
      end
      if (t_pins == 0 && !peer_start_in(d, m.t + 9, m.t + 12)) begin
        n_lost_sender++;
        continue;
      end
    end
    bad++;
    if (bad <= 10)
      tb_error($sformatf(
               "%s: LL message taken @%0d: %0d copies, %0d verdicts on them, delivered %0d times, beat 0 at the pins @%0d, peer's o_link_up %0s then",
               env.ll_sb[d].name, m.t, n_copies, n_verdicts, n_deliver, t_pins,
               peer_down_in(r, t_pins + longint'(chan), t_pins + longint'(chan)) ? "low" : "high"));
  end
endfunction

task retrain_peer_align();
  int unsigned downs[2];
  int reached;
  int rounds;
  int bad;
  int delivered;
  int aborted;
  int lost_sender;
  int lost_receiver;
  int late;
  int worst;
  longint unsigned t_drop;
  longint unsigned fs;
  bit [31:0] hdr;
  setup(32);
  peer_on = 1;
  fork
    peer_watch();
  join_none
  env.track_link_down();
  for (int i = 0; i < 2; i++) begin
    env.ll_sb[i].drops_are_retrains = 1;
    downs[i] = 0;
  end
  traffic(0, 0, 1, 1);
  set_ll_rate(100);
  reached = 0;
  rounds = 0;

  // first bring-up
  env.lane[1].sb_lose_type  = SB_READY;
  env.lane[1].sb_lose_count = 1;
  env.apb_write_both(REG_MODE_REQ, 32'h0);
  env.apb_write_both(REG_CTRL, 32'h1);
  peer_round("first bring-up", rng.range(0, 17), 60000, reached);
  rounds++;
  peer_settle("after the first bring-up", downs);

  // a bring-up after a link-down
  tb_note("LINK_EN of both cleared");
  env.apb_write_both(REG_CTRL, 32'h0);
  wait_down(0, 4000, "LINK_EN cleared");
  wait_down(1, 4000, "LINK_EN cleared");
  env.cycles(400);
  env.rearm_link_down(0);
  env.rearm_link_down(1);
  downs[0] = env.n_downs[0];
  downs[1] = env.n_downs[1];
  env.lane[1].sb_lose_type  = SB_READY;
  env.lane[1].sb_lose_count = 1;
  env.apb_write_both(REG_CTRL, 32'h1);
  peer_round("second bring-up", rng.range(18, 35), 60000, reached);
  rounds++;
  peer_settle("after the second bring-up", downs);

  // retrains started by A in which B's READY is lost
  for (int k = 0; k < 6; k++) begin
    env.lane[1].sb_lose_type  = SB_READY;
    env.lane[1].sb_lose_count = 1;
    tb_note($sformatf("retrain round %0d: CTRL.RETRAIN of A", k));
    env.apb[0].write(REG_CTRL, 32'h3);
    watch_a_drop(200, t_drop, fs, hdr);
    if (t_drop == 0) tb_error($sformatf("retrain round %0d: A's link still up after CTRL.RETRAIN", k));
    peer_round($sformatf("retrain round %0d", k), 6 * k + rng.range(0, 5), 20000, reached);
    rounds++;
    peer_settle($sformatf("after retrain round %0d", k), downs);
  end
  env.lane[1].sb_lose_count = 0;

  check_resumed("after the last round", 3000);
  finish_traffic(0, 0, 0);
  report_down_outcome();
  peer_on = 0;
  env.cycles(2);

  bad = peer_check_takes();
  $display("RESULT retrain_peer_align %0d of %0d writes with A up and B not, %0d handshakes without flits",
           reached, rounds, bad);
  if (reached != rounds)
    tb_error($sformatf("%0d of %0d writes of CTRL.RETRAIN came with A up and B not", reached, rounds));
  for (int d = 0; d < 2; d++) begin
    peer_check_messages(d, delivered, aborted, lost_sender, lost_receiver, late, worst);
    $display("RESULT retrain_peer_align %s: %0d messages taken, %0d delivered (%0d later than 14 cycles, worst %0d cycles target 14), %0d poisoned once, %0d lost at the sender, %0d lost at a receiver that aborted",
             env.ll_sb[d].name, peer_takes[d].size(), delivered, late, worst, aborted, lost_sender,
             lost_receiver);
    if (delivered == 0) tb_error($sformatf("%s: no LL message delivered", env.ll_sb[d].name));
  end
  check_no_fresh_aborts("retrain_peer_align");
endtask

// BULK ACROSS A BRING-UP WITH A LOST READY
// B's READY is lost, so B sends flits and takes bulk at its ports for one resend period before A's
// transmitter starts. Saturated AXI and stream traffic and LL in 30% of the cycles both ways, then a
// retrain of A in which B's READY is lost again. Nothing may be lost, duplicated or reordered.
task bringup_ready_lost();
  longint unsigned t_drop;
  longint unsigned fs;
  bit [31:0] hdr;
  setup(32);
  env.track_link_down();
  for (int i = 0; i < 2; i++) env.ll_sb[i].drops_are_retrains = 1;
  traffic(1, 1, 1, 1);
  set_ll_rate(30);
  env.lane[1].sb_lose_type  = SB_READY;
  env.lane[1].sb_lose_count = 1;
  env.apb_write_both(REG_MODE_REQ, 32'h0);
  env.apb_write_both(REG_CTRL, 32'h1);
  env.wait_link(60000, "bring-up with B's READY lost");
  $display("RESULT bringup_ready_lost first flit of B @%0d, of A @%0d", env.up_at[1], env.up_at[0]);
  if (env.up_at[0] < env.up_at[1] + 256)
    tb_error("A's transmitter did not start a resend period after B's, the case was not reached");
  env.cycles(3000);

  env.lane[1].sb_lose_type  = SB_READY;
  env.lane[1].sb_lose_count = 1;
  tb_note("CTRL.RETRAIN of A with B's READY lost again");
  env.apb[0].write(REG_CTRL, 32'h3);
  watch_a_drop(200, t_drop, fs, hdr);
  if (t_drop == 0) tb_error("A's link still up after CTRL.RETRAIN");
  env.wait_link(20000, "retrain with B's READY lost");
  env.lane[1].sb_lose_count = 0;
  check_resumed("after the retrain", 3000);
  finish_traffic(0, 0, 0);
  check_no_fresh_aborts("bringup_ready_lost");
  for (int i = 0; i < 2; i++)
    if (env.n_downs[i] != 0) tb_error($sformatf("%s took the link down", env.side_name[i]));
endtask
