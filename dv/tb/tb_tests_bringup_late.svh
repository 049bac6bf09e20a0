// LATE LINK-UP OF ONE ADAPTER
// B's READY is lost in the bring-up, so B sends flits a resend period before A's transmitter starts.
// One test has B's payload flits running across A's start, the other has B's window full with only
// idle flits on the way; included in kd_tests
task run_bringup_late(string name, output bit found);
  found = 1;
  case (name)
    "bringup_late_gap": bringup_late_gap();
    "bringup_late_full_window": bringup_late_full_window();
    default: found = 0;
  endcase
endtask

localparam int LATE_GAP_LEAD = 400;  // B's traffic starts this long after its lost READY
localparam int LATE_TIMEOUT = 1024;  // REPLAY_TIMEOUT of B in both tests
localparam int LATE_REFUSE_EDGE = 40;  // B flits reaching A's pins this long before A's start may be taken
localparam int LATE_TAKE_EDGE = 8;  // and this long after it may still be refused
localparam int LATE_NAK_BOUND = 128;
localparam int LATE_REPLAY_REACH = 32;  // replay start to the transmit pins
localparam int LATE_WINDOW = 64;
localparam int LATE_NO_ACK = 127;  // low 7 bits of sequence 1023

typedef struct {
  longint unsigned t;
  bit [31:0] hdr;
} late_hdr_t;

bit late_on;
late_hdr_t late_hdrs[2][$];  // header of every flit at each adapter's transmit pins
longint unsigned late_ready_at[$];  // READY sends at B's sideband pins

// HELPERS

// Headers at x16 lie on lane 0 in the cycle of the flit start
task late_watch();
  bit sb_prev;
  late_hdr_t h;
  sb_prev = 0;
  while (late_on) begin
    @(negedge env.vif[0].clk);
    for (int s = 0; s < 2; s++)
      if (env.vif[s].rst_n && env.vif[s].tx_flit_start) begin
        h.t = tb_cycle;
        h.hdr = env.vif[s].phy_tx_data[0];
        late_hdrs[s].push_back(h);
      end
    if (env.vif[1].sb_tx_valid && !sb_prev && env.vif[1].sb_tx_data == SB_READY)
      late_ready_at.push_back(tb_cycle);
    sb_prev = env.vif[1].sb_tx_valid;
  end
endtask

// Raised timer of B, B's READY lost, then LINK_EN on both at x16 with FEC off
task late_bring_up(string name);
  setup(32);
  env.track_link_down();
  for (int i = 0; i < 2; i++) env.ll_sb[i].drops_are_retrains = 1;
  late_on = 1;
  fork
    late_watch();
  join_none
  env.apb[1].write(REG_REPLAY_TIMEOUT, LATE_TIMEOUT);
  env.lane[1].sb_lose_type  = SB_READY;
  env.lane[1].sb_lose_count = 1;
  env.apb_write_both(REG_MODE_REQ, 32'h0);
  env.apb_write_both(REG_CTRL, 32'h1);
  tb_note($sformatf("%s: REPLAY_TIMEOUT of B %0d, B's READY to be lost", name, LATE_TIMEOUT));
endtask

function bit late_is_payload(late_hdr_t h);
  return is_payload_type(hdr_ftype(h.hdr));
endfunction

function int late_seq(late_hdr_t h);
  return hdr_seq(h.hdr);
endfunction

// Index of the first replayed payload flit of B (a sequence number other than the next new one)
// starting at or after cycle t, or -1
function int late_b_replay(longint unsigned t);
  int next;
  next = 0;
  foreach (late_hdrs[1][i]) begin
    if (!late_is_payload(late_hdrs[1][i])) continue;
    if (late_seq(late_hdrs[1][i]) != next && late_hdrs[1][i].t >= t) return i;
    if (late_seq(late_hdrs[1][i]) == next) next = (next + 1) % 1024;
  end
  return -1;
endfunction

// First header of A with the NAK bit, or -1. Every header of A before it and before cycle t_end must
// ack 1023.
function int late_a_nak(string name, longint unsigned t_end);
  int bad;
  bad = 0;
  foreach (late_hdrs[0][i]) begin
    if (hdr_nak(late_hdrs[0][i].hdr)) return i;
    if (late_hdrs[0][i].t < t_end && hdr_ack(late_hdrs[0][i].hdr) != LATE_NO_ACK) begin
      if (bad == 0)
        tb_error($sformatf("%s: header %08h of A @%0d acks before B's flit 0 reached A", name,
                           late_hdrs[0][i].hdr, late_hdrs[0][i].t));
      bad++;
    end
  end
  return -1;
endfunction

// End-to-end checks shared by both tests: traffic flows again and drains, one replay of B and none
// of A, no retrain, link-down or discarded ack
task late_finish(string name);
  bit [31:0] v[2];
  check_resumed("after the late link-up", 3000);
  finish_traffic(0, 0, 0);
  check_no_fresh_aborts(name);
  read_both(REG_CNT_REPLAY, v);
  $display("RESULT %s CNT_REPLAY A %0d B %0d", name, v[0], v[1]);
  if (v[0] != 0 || v[1] != 1)
    tb_error($sformatf("%s: CNT_REPLAY of A %0d and of B %0d, expected 0 and 1", name, v[0], v[1]));
  read_both(REG_CNT_RETRAIN, v);
  for (int i = 0; i < 2; i++)
    if (v[i] != 0) tb_error($sformatf("%s: CNT_RETRAIN of %s is %0d", name, env.side_name[i], v[i]));
  read_both(REG_CNT_BAD_ACK, v);
  for (int i = 0; i < 2; i++)
    if (v[i] != 0) tb_error($sformatf("%s: CNT_BAD_ACK of %s is %0d", name, env.side_name[i], v[i]));
  for (int i = 0; i < 2; i++)
    if (env.n_downs[i] != 0) tb_error($sformatf("%s: %s took the link down", name, env.side_name[i]));
endtask

// GAP AFTER REFUSED FLITS
// Traffic starts LATE_GAP_LEAD cycles after B's lost READY, so B's payload flits run back to back
// across A's start with its window not yet full. The raised timer of B keeps a timeout replay out of
// the way, so the replay from flit 0 can only answer A's NAK.
task bringup_late_gap();
  string name;
  longint unsigned a_start;
  longint unsigned arrive;
  longint unsigned t_nak;
  longint unsigned t_replay;
  int chan_ba;
  int chan_ab;
  int first;
  int earliest;
  int latest;
  int nak;
  int replay;
  bit reached;
  name = "bringup_late_gap";
  late_bring_up(name);

  while (late_ready_at.size() == 0 && tb_cycle < 60000) env.cycles(1);
  if (late_ready_at.size() == 0) begin
    tb_error($sformatf("%s: B sent no READY", name));
    return;
  end
  while (tb_cycle < late_ready_at[0] + LATE_GAP_LEAD) env.cycles(1);
  traffic(1, 1, 1, 1);
  set_ll_rate(30);
  env.wait_link(60000, "bring-up with B's READY lost");
  env.cycles(2000);
  late_on = 0;
  env.cycles(2);

  // B's flits around A's start, as they reach A's receive pins
  chan_ba = env.lane[1].chan_delay();
  chan_ab = env.lane[0].chan_delay();
  a_start = late_hdrs[0][0].t;
  first = -1;
  earliest = -1;
  latest = -1;
  reached = 1;
  foreach (late_hdrs[1][i]) begin
    arrive = late_hdrs[1][i].t + longint'(chan_ba);
    if (arrive + LATE_REFUSE_EDGE < a_start || arrive > a_start + LATE_TAKE_EDGE) continue;
    if (!late_is_payload(late_hdrs[1][i]) || late_seq(late_hdrs[1][i]) == 0) reached = 0;
    if (earliest < 0) earliest = i;
    latest = i;
    if (first < 0 && arrive >= a_start) first = i;
  end
  if (first <= 0) reached = 0;
  $display("RESULT %s READY of B lost @%0d, first flit of B @%0d, of A @%0d, B's traffic from @%0d",
           name, late_ready_at[0], late_hdrs[1][0].t, a_start, late_ready_at[0] + LATE_GAP_LEAD);
  // The ports do not show the cycle of tx_en or of the receiver's decision, so the gap flit is only
  // known to lie among the flits that reach A's pins near its start.
  if (first > 0 && earliest >= 0)
    $display("RESULT %s first flit of B at A's pins after A's start: sequence %0d @%0d, the flit before it sequence %0d @%0d, gap flit one of sequences %0d to %0d",
             name, late_seq(late_hdrs[1][first]), late_hdrs[1][first].t + longint'(chan_ba),
             late_seq(late_hdrs[1][first-1]), late_hdrs[1][first-1].t + longint'(chan_ba),
             late_seq(late_hdrs[1][earliest]), late_seq(late_hdrs[1][latest]));
  if (!reached) begin
    tb_error($sformatf(
             "%s: B's flits reaching A from %0d cycles before its start to %0d after it are not all new payload flits past sequence 0, the case was not reached",
             name, LATE_REFUSE_EDGE, LATE_TAKE_EDGE));
    late_finish(name);
    return;
  end

  // A's NAK with no ack
  nak = late_a_nak(name, '1);
  if (nak < 0) begin
    tb_error($sformatf("%s: A sent no NAK", name));
    late_finish(name);
    return;
  end
  t_nak = late_hdrs[0][nak].t;
  arrive = late_hdrs[1][first].t + longint'(chan_ba);
  $display("RESULT %s NAK of A @%0d, header %08h, %0d cycles after the gap flit reached A", name,
           t_nak, late_hdrs[0][nak].hdr, longint'(t_nak) - longint'(arrive));
  if (hdr_ack(late_hdrs[0][nak].hdr) != LATE_NO_ACK)
    tb_error($sformatf("%s: A's first NAK acks %0d, expected 127 (1023)", name,
                       hdr_ack(late_hdrs[0][nak].hdr)));
  if (t_nak < a_start || t_nak > arrive + LATE_NAK_BOUND)
    tb_error($sformatf("%s: A's NAK @%0d is not within %0d cycles after the gap flit @%0d", name,
                       t_nak, LATE_NAK_BOUND, arrive));

  // B's replay from flit 0, and none before the NAK reached B
  replay = late_b_replay(0);
  if (replay < 0) begin
    tb_error($sformatf("%s: B never replayed", name));
    late_finish(name);
    return;
  end
  t_replay = late_hdrs[1][replay].t;
  $display("RESULT %s replay of B from sequence %0d @%0d, %0d cycles after A's NAK", name,
           late_seq(late_hdrs[1][replay]), t_replay, longint'(t_replay) - longint'(t_nak));
  if (late_seq(late_hdrs[1][replay]) != 0)
    tb_error($sformatf("%s: B's replay starts at sequence %0d, expected 0", name,
                       late_seq(late_hdrs[1][replay])));
  if (t_replay < t_nak + longint'(chan_ab) || t_replay > t_nak + longint'(chan_ab) + LATE_NAK_BOUND)
    tb_error($sformatf("%s: B's replay @%0d is not within %0d cycles after A's NAK reached B @%0d",
                       name, t_replay, LATE_NAK_BOUND, t_nak + longint'(chan_ab)));
  late_finish(name);
endtask

// FULL WINDOW WITH IDLE FLITS IN FLIGHT
// Saturated traffic from LINK_EN fills B's 64 flits within about 256 cycles, well before A's start.
// B then sends idle flits until its raised timer replays from flit 0, after A is up.
task bringup_late_full_window();
  string name;
  longint unsigned a_start;
  longint unsigned t_first;
  longint unsigned t_last;
  longint unsigned t_replay;
  int chan_ba;
  int replay;
  int last;
  int fresh;
  int nak;
  bit reached;
  name = "bringup_late_full_window";
  traffic(1, 1, 1, 1);
  set_ll_rate(30);
  late_bring_up(name);
  env.wait_link(60000, "bring-up with B's READY lost");
  env.cycles(2000);
  late_on = 0;
  env.cycles(2);

  chan_ba = env.lane[1].chan_delay();
  a_start = late_hdrs[0][0].t;
  replay = late_b_replay(0);
  fresh = 0;
  last = -1;
  t_first = 0;
  foreach (late_hdrs[1][i]) begin
    if (replay >= 0 && i >= replay) break;
    if (!late_is_payload(late_hdrs[1][i])) continue;
    if (fresh == 0) t_first = late_hdrs[1][i].t;
    fresh++;
    last = i;
  end
  $display("RESULT %s READY of B lost @%0d, first flit of B @%0d, of A @%0d", name,
           (late_ready_at.size() > 0) ? late_ready_at[0] : 0, late_hdrs[1][0].t, a_start);
  if (last < 0 || replay < 0) begin
    tb_error($sformatf("%s: %0d payload flits of B and %0s replay, the case was not reached", name,
                       fresh, (replay < 0) ? "no" : "a"));
    late_finish(name);
    return;
  end
  t_last = late_hdrs[1][last].t;
  t_replay = late_hdrs[1][replay].t;
  $display("RESULT %s %0d new payload flits of B from @%0d, the last (sequence %0d) @%0d reaching A @%0d, %0d cycles before A's start",
           name, fresh, t_first, late_seq(late_hdrs[1][last]), t_last, t_last + longint'(chan_ba),
           longint'(a_start) - longint'(t_last + longint'(chan_ba)));
  reached = fresh == LATE_WINDOW && t_last + longint'(chan_ba) + LATE_REFUSE_EDGE < a_start &&
      t_replay + longint'(chan_ba) > a_start + LATE_TAKE_EDGE;
  if (!reached) begin
    tb_error($sformatf(
             "%s: B's window was not full with only idle flits on their way to A from %0d cycles before its start to %0d after it, the case was not reached",
             name, LATE_REFUSE_EDGE, LATE_TAKE_EDGE));
    late_finish(name);
    return;
  end

  // no NAK from A, and the timer replays from flit 0
  nak = late_a_nak(name, t_replay + longint'(chan_ba));
  $display("RESULT %s replay of B from sequence %0d @%0d, %0d cycles after B's first flit, %0d after its first payload flit, REPLAY_TIMEOUT %0d, first NAK of A @%0d",
           name, late_seq(late_hdrs[1][replay]), t_replay, t_replay - late_hdrs[1][0].t,
           t_replay - t_first, LATE_TIMEOUT, (nak < 0) ? 0 : late_hdrs[0][nak].t);
  if (nak >= 0) tb_error($sformatf("%s: A sent a NAK @%0d", name, late_hdrs[0][nak].t));
  if (late_seq(late_hdrs[1][replay]) != 0)
    tb_error($sformatf("%s: B's replay starts at sequence %0d, expected 0", name,
                       late_seq(late_hdrs[1][replay])));
  // B acks nothing of its own before the replay, so its timer runs from its link-up at the latest
  if (t_replay < late_hdrs[1][0].t + LATE_TIMEOUT ||
      t_replay > t_first + LATE_TIMEOUT + LATE_REPLAY_REACH)
    tb_error($sformatf("%s: B's replay @%0d is not %0d to %0d cycles after its first payload flit",
                       name, t_replay, LATE_TIMEOUT, LATE_TIMEOUT + LATE_REPLAY_REACH));
  late_finish(name);
endtask
