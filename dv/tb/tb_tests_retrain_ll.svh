// LL INPUT IN A RETRAIN, included in kd_tests
task run_retrain_ll(string name, output bit found);
  found = 1;
  case (name)
    "retrain_ll_offer": retrain_ll_offer(0);
    "retrain_ll_offer_x8": retrain_ll_offer(1);
    default: found = 0;
  endcase
endtask

// Offer kinds of one retrain
localparam int OFFER_NONE = 0;
localparam int OFFER_TRAIN = 1;  // one cycle, the cycle after A's lanes carry training words again
localparam int OFFER_AIMED = 2;  // one cycle, at the predicted abort cycle
localparam int OFFER_AFTER_ABORT = 3;  // one cycle, a given number of cycles after the abort
localparam int OFFER_ABORT_RUN = 4;  // every cycle around the abort
localparam int OFFER_RETURN_RUN = 5;  // every cycle from the first end word to after the first flit

localparam int LS_RETRAIN = 7;
localparam int RUN_AFTER = 40;  // cycles a run of offers goes on after its event
localparam int LOST_REACH = 32;  // a message taken this close to an abort may be lost in a cut flit
localparam int LL_LIMIT = 14;

typedef struct {
  int kind;
  int offset;
  longint unsigned write;
  longint unsigned abort_a;
  longint unsigned abort_b;
  longint unsigned train;
  longint unsigned end_words;
  longint unsigned flits_a;
  longint unsigned flits_b;
  longint unsigned single_at;
  bit single_taken;
  longint unsigned run_first;
  longint unsigned run_last;
} offer_round_t;

bit offer_on;
bit offer_background;
int offer_kind;
int offer_offset;
longint unsigned offer_aim;
longint unsigned offer_run_from;
int offer_abort_delay;  // CTRL write to the abort, from the first retrain

// Message on the LL input of A
kd_ll_msg offer_msg;
bit offer_once;

// Events of the retrain in progress, seen at the pins
bit offer_armed;
bit offer_up_prev[2];
longint unsigned offer_abort[2];
longint unsigned offer_flits[2];
longint unsigned offer_train[2];  // first cycle with every lane training
longint unsigned offer_end_words;
longint unsigned offer_ready[2][$];  // o_ll_ready high between the abort and the next flit
longint unsigned offer_taken[2][$];  // handshakes in the same cycles
longint unsigned offer_single_at;
bit offer_single_taken;
longint unsigned offer_run_first;
longint unsigned offer_run_last;

offer_round_t offer_rounds[$];
kd_ll_msg offer_accepted[$];
longint unsigned offer_accepted_at[$];

// WORDS ON THE TRANSMIT LANES
function bit offer_training_word(bit [31:0] w, int lane, bit [7:0] code);
  bit [4:0] l;
  bit [7:0] count;
  l = w[20:16];
  count = w[15:8];
  return w[31:24] == code && w[23:21] == 0 && int'(l) == lane &&
      w[7:0] == (code ^ {l[2:0], l} ^ {count[3:0], count[7:4]} ^ 8'h96);
endfunction

function bit offer_all_training(bit [17:0][31:0] d);
  for (int j = 0; j < 18; j++) if (!offer_training_word(d[j], j, 8'hC5)) return 0;
  return 1;
endfunction

function bit offer_any_end_word(bit [17:0][31:0] d);
  for (int j = 0; j < 18; j++) if (offer_training_word(d[j], j, 8'h3A)) return 1;
  return 0;
endfunction

// DRIVER OF A'S LL INPUT
function void offer_new(bit once);
  kd_ll_msg m;
  m = new();
  m.tag = env.lls[0].next_tag;
  env.lls[0].next_tag++;
  m.len = rng.range(1, 56);
  for (int k = 0; k < 56; k++) m.data[k] = (k < m.len) ? 8'(rng.below(256)) : 8'h0;
  env.lls[0].cur = m;
  env.lls[0].n_msgs++;
  offer_msg  = m;
  offer_once = once;
endfunction

function void offer_withdraw();
  env.lls[0].cur = null;
  offer_msg = null;
endfunction

function void offer_drive();
  bit single;
  bit run;
  if (!env.vif[0].rst_n) return;
  if (offer_msg != null && offer_once) offer_withdraw();
  single = 0;
  run = 0;
  case (offer_kind)
    OFFER_TRAIN: single = offer_train[0] != 0 && tb_cycle == offer_train[0] + 1;
    OFFER_AIMED: single = tb_cycle == offer_aim;
    OFFER_AFTER_ABORT:
    single = offer_abort[0] != 0 && tb_cycle == offer_abort[0] + longint'(offer_offset);
    OFFER_ABORT_RUN:
    run = offer_run_from != 0 && tb_cycle >= offer_run_from &&
        (offer_abort[0] == 0 || tb_cycle <= offer_abort[0] + RUN_AFTER);
    OFFER_RETURN_RUN:
    run = offer_end_words != 0 && (offer_flits[0] == 0 || tb_cycle <= offer_flits[0] + RUN_AFTER);
    default: ;
  endcase
  if (single) begin
    offer_new(1);
    offer_single_at = tb_cycle;
  end else if (run) begin
    if (offer_msg == null) offer_new(0);
    if (offer_run_first == 0) offer_run_first = tb_cycle;
    offer_run_last = tb_cycle;
  end else if (offer_background) begin
    if (offer_msg == null && rng.chance(10, 100)) offer_new(0);
  end else if (offer_msg != null) offer_withdraw();
endfunction

// PORT WATCH, middle of the cycle
function void offer_watch();
  bit up;
  bit [17:0][31:0] d;
  for (int s = 0; s < 2; s++) begin
    if (!env.vif[s].rst_n) continue;
    up = env.vif[s].link_up;
    if (offer_armed && offer_abort[s] == 0 && offer_up_prev[s] && !up) offer_abort[s] = tb_cycle;
    offer_up_prev[s] = up;
    if (offer_abort[s] == 0 || offer_flits[s] != 0) continue;

    // a flit that starts in the abort cycle is cut, so flits are back only after training
    d = env.vif[s].phy_tx_data;
    if (offer_train[s] == 0 && offer_all_training(d)) offer_train[s] = tb_cycle;
    if (s == 0 && offer_end_words == 0 && offer_any_end_word(d)) offer_end_words = tb_cycle;
    if (offer_train[s] != 0 && env.vif[s].tx_flit_start) offer_flits[s] = tb_cycle;
    else begin
      if (env.vif[s].ll_ready) offer_ready[s].push_back(tb_cycle);
      if (env.vif[s].ll_valid && env.vif[s].ll_ready) offer_taken[s].push_back(tb_cycle);
    end
  end

  if (env.vif[0].rst_n && env.vif[0].ll_valid && env.vif[0].ll_ready) begin
    if (offer_msg == null) tb_error("A took an LL message that the test did not offer");
    else begin
      offer_accepted.push_back(offer_msg);
      offer_accepted_at.push_back(tb_cycle);
      if (offer_once) offer_single_taken = 1;
      offer_msg = null;
    end
  end
endfunction

// The driver acts after the clock edge and before the agents drive at 0.1
task offer_drive_hook();
  while (offer_on) begin
    @(posedge env.vif[0].clk);
    #0.05;
    offer_drive();
  end
endtask

task offer_watch_hook();
  while (offer_on) begin
    @(negedge env.vif[0].clk);
    offer_watch();
  end
endtask

// ONE RETRAIN
function string offer_kind_name(int kind, int offset);
  case (kind)
    OFFER_TRAIN: return "one cycle after the training words";
    OFFER_AIMED: return "one cycle at the abort";
    OFFER_AFTER_ABORT: return $sformatf("one cycle %0d after the abort", offset);
    OFFER_ABORT_RUN: return "every cycle around the abort";
    OFFER_RETURN_RUN: return "every cycle around the first flit";
    default: return "none";
  endcase
endfunction

function string offer_taken_text(int s);
  string t;
  kd_ll_msg m;
  t = "";
  foreach (offer_taken[s][i]) begin
    if (offer_taken[s][i] + UP_EDGE >= offer_flits[s]) continue;
    t = {t, $sformatf("; taken @%0d, %0d cycles after the abort", offer_taken[s][i],
                      offer_taken[s][i] - offer_abort[s])};
    if (s == 1) continue;
    if (offer_train[0] != 0)
      t = {t, $sformatf(" and %0d after the training words", int'(offer_taken[s][i]) -
                        int'(offer_train[0]))};
    m = null;
    foreach (offer_accepted_at[k])
    if (offer_accepted_at[k] == offer_taken[s][i]) m = offer_accepted[k];
    if (m != null && m.lat >= 0)
      t = {t, $sformatf(", first beat at B %0d cycles after the handshake, channel delay excluded",
                        m.lat)};
  end
  return t;
endfunction

// No handshake, and o_ll_ready low, from the abort until flits leave again. A cycle up to UP_EDGE
// before the first flit may go either way, as at a bring-up.
function void offer_judge(string what);
  int n_ready;
  int n_taken;
  longint unsigned first;
  for (int s = 0; s < 2; s++) begin
    n_ready = 0;
    n_taken = 0;
    first = 0;
    foreach (offer_ready[s][i])
    if (offer_ready[s][i] + UP_EDGE < offer_flits[s]) begin
      if (n_ready == 0) first = offer_ready[s][i];
      n_ready++;
    end
    foreach (offer_taken[s][i]) if (offer_taken[s][i] + UP_EDGE < offer_flits[s]) n_taken++;
    if (n_ready > 0)
      tb_error($sformatf(
               "%s: o_ll_ready of %s high in %0d cycles from the abort @%0d to the first flit @%0d, first @%0d; %0d LL messages taken%s",
               what, env.side_name[s], n_ready, offer_abort[s], offer_flits[s], first, n_taken,
               offer_taken_text(s)));
  end
endfunction

task offer_round(int k, int kind, int offset, int slot);
  offer_round_t r;
  longint unsigned t_access;
  longint unsigned t_write;
  bit [31:0] st;
  bit status_read;
  int settle;
  int n;
  string what;
  what = $sformatf("retrain %0d (%s)", k, offer_kind_name(kind, offset));

  // A's holding register is empty when the round starts
  offer_background = 0;
  env.cycles(64 + rng.range(0, slot - 1));
  for (int s = 0; s < 2; s++) begin
    offer_abort[s] = 0;
    offer_flits[s] = 0;
    offer_ready[s] = {};
    offer_taken[s] = {};
    offer_up_prev[s] = env.vif[s].link_up;
    offer_train[s] = 0;
  end
  offer_end_words = 0;
  offer_single_at = 0;
  offer_single_taken = 0;
  offer_run_first = 0;
  offer_run_last = 0;
  offer_run_from = 0;
  offer_offset = offset;
  if (!(env.vif[0].link_up && env.vif[1].link_up)) tb_error($sformatf("%s: link not up", what));
  offer_armed = 1;

  if (kind == OFFER_ABORT_RUN) begin
    offer_run_from = tb_cycle + 1;
    offer_kind = kind;
    env.cycles(rng.range(16, 32));
  end
  t_access = tb_cycle + 6;
  offer_aim = t_access + longint'(offer_abort_delay);
  offer_kind = kind;
  tb_note($sformatf("%s: CTRL = 3 at A", what));
  aimed_write(0, REG_CTRL, 32'h3, t_access, t_write);

  n = 0;
  while (offer_abort[0] == 0 && n < 2000) begin
    env.cycles(1);
    n++;
  end
  if (offer_abort[0] == 0) begin
    tb_error($sformatf("%s: o_link_up of A still high %0d cycles after the CTRL write", what, n));
    offer_kind = OFFER_NONE;
    offer_armed = 0;
    return;
  end

  // STATUS reads the retrain state once the training words are out
  n = 0;
  status_read = 0;
  while ((offer_flits[0] == 0 || offer_flits[1] == 0) && n < 16384 + 2000) begin
    if (!status_read && offer_train[0] != 0 && offer_flits[0] == 0) begin
      status_read = 1;
      env.apb[0].read(REG_STATUS, st);
      if (int'(st[3:0]) != LS_RETRAIN && offer_flits[0] == 0)
        tb_error($sformatf("%s: STATUS of A %08h after the training words, link state %0d", what,
                           st, st[3:0]));
    end
    env.cycles(1);
    n++;
  end
  if (offer_flits[0] == 0 || offer_flits[1] == 0) begin
    tb_error($sformatf("%s: no flit again from A @%0d or B @%0d, %0d cycles after the abort", what,
                       offer_flits[0], offer_flits[1], n));
    offer_kind = OFFER_NONE;
    offer_armed = 0;
    return;
  end
  env.wait_link(4000, what);

  // offers of a run stop RUN_AFTER cycles after their event, and copies of the messages taken in
  // the retrain reach B
  settle = RUN_AFTER + 4;
  if (settle < 2 * env.lane[0].chan_delay() + 32) settle = 2 * env.lane[0].chan_delay() + 32;
  env.cycles(settle);
  offer_kind  = OFFER_NONE;
  offer_armed = 0;
  env.cycles(2);
  offer_judge(what);

  r.kind = kind;
  r.offset = offset;
  r.write = t_write;
  r.abort_a = offer_abort[0];
  r.abort_b = offer_abort[1];
  r.train = offer_train[0];
  r.end_words = offer_end_words;
  r.flits_a = offer_flits[0];
  r.flits_b = offer_flits[1];
  r.single_at = offer_single_at;
  r.single_taken = offer_single_taken;
  r.run_first = offer_run_first;
  r.run_last = offer_run_last;
  offer_rounds.push_back(r);
  $display(
      "%s: write @%0d, abort @%0d (B @%0d), all lanes training @%0d, first end word @%0d, first flit @%0d (B @%0d)%s",
      what, t_write, r.abort_a, r.abort_b, r.train, r.end_words, r.flits_a, r.flits_b,
      (r.single_at != 0) ?
      $sformatf(", offer @%0d (%0d after the abort, %0d before the first flit) %s", r.single_at,
                int'(r.single_at) - int'(r.abort_a), int'(r.flits_a) - int'(r.single_at),
                r.single_taken ? "taken" : "not taken") :
      (r.run_first != 0) ? $sformatf(", offers @%0d to @%0d", r.run_first, r.run_last) : "");

  offer_background = 1;
  env.cycles(rng.range(600, 900));
endtask

// CHECKS OVER EVERY MESSAGE TAKEN AT A
// Messages take the numbers 0, 1, 2 and so on in the order they were taken, because the link stays
// up from its bring-up. A message taken just before an abort may be lost in a cut flit, and one
// still held at the abort leaves in the first flits after the retrain, outside the latency limit.
function void offer_check(string name, bit x8);
  kd_ll_msg m;
  longint unsigned t;
  int next_abort;
  bit in_retrain;
  int n_lost;
  int n_held;
  int n_held_delivered;
  int n_timed;
  int n_bad_num;
  int worst;
  int worst_beat;
  int held_min;
  int held_max;
  int beat_skew;
  int extra;

  // Skew of the lanes that carry beat 0, against the largest of all 18 lanes, which the scoreboard
  // takes out
  beat_skew = 0;
  for (int l = 0; l < (x8 ? 8 : 16); l++)
    if (env.lane[0].skew[l] > beat_skew) beat_skew = env.lane[0].skew[l];
  extra = env.lane[0].max_skew() - beat_skew;

  n_lost = 0;
  n_held = 0;
  n_held_delivered = 0;
  n_timed = 0;
  n_bad_num = 0;
  worst = -1;
  worst_beat = -1;
  held_min = 1000000;
  held_max = -1;
  foreach (offer_accepted[i]) begin
    m = offer_accepted[i];
    t = offer_accepted_at[i];
    next_abort = -1;
    in_retrain = 0;
    foreach (offer_rounds[k]) begin
      if (next_abort < 0 && t < offer_rounds[k].abort_a) next_abort = k;
      if (t >= offer_rounds[k].abort_a && t + UP_EDGE < offer_rounds[k].flits_a) in_retrain = 1;
    end

    if (m.placed && m.num != i % 65536) begin
      n_bad_num++;
      if (n_bad_num <= 10)
        tb_error($sformatf("%s: LL tag %0d taken @%0d is message %0d of A and carries number %0d",
                           name, m.tag, t, i, m.num));
    end

    // reported with its retrain
    if (in_retrain) continue;

    if (!m.placed) begin
      if (next_abort < 0 || t + LOST_REACH < offer_rounds[next_abort].abort_a)
        tb_error($sformatf("%s: LL tag %0d taken @%0d was never sent whole", name, m.tag, t));
      else n_lost++;
      continue;
    end

    if (next_abort >= 0 && m.t_tx >= offer_rounds[next_abort].flits_a) begin
      n_held++;
      if (m.delivered == 1) n_held_delivered++;
      if (m.lat >= 0 && m.lat < held_min) held_min = m.lat;
      if (m.lat > held_max) held_max = m.lat;
      tb_note($sformatf(
              "%s: LL tag %0d taken @%0d, %0d cycles before the abort @%0d, sent @%0d after the retrain, latency %0d, %0d verdicts, delivered %0d times",
              name, m.tag, t, offer_rounds[next_abort].abort_a - t,
              offer_rounds[next_abort].abort_a, m.t_tx, m.lat, m.verdicts, m.delivered));
      if (m.verdicts != 1 || m.delivered > 1)
        tb_error($sformatf(
                 "%s: LL tag %0d held through the retrain @%0d got %0d verdicts and was delivered %0d times",
                 name, m.tag, offer_rounds[next_abort].abort_a, m.verdicts, m.delivered));
      continue;
    end

    if (m.lat < 0) begin
      tb_error($sformatf("%s: LL tag %0d taken @%0d, sent @%0d, no copy at B", name, m.tag, t,
                         m.t_tx));
      continue;
    end
    n_timed++;
    if (m.lat > worst) worst = m.lat;
    if (m.lat + extra > worst_beat) worst_beat = m.lat + extra;
    if (m.lat > LL_LIMIT)
      tb_error($sformatf(
               "%s: LL tag %0d taken @%0d, first beat at B %0d cycles after the handshake, channel delay excluded",
               name, m.tag, t, m.lat));
    if (m.verdicts != 1 || m.delivered != 1)
      tb_error($sformatf("%s: LL tag %0d taken @%0d got %0d verdicts and was delivered %0d times",
                         name, m.tag, t, m.verdicts, m.delivered));
  end

  $display(
      "RESULT %s: %0d LL messages taken at A, %0d within the limit (worst %0d cycles, target %0d), %0d held through a retrain (%0d delivered, latency %0d to %0d), %0d lost in a flit cut by the abort",
      name, offer_accepted.size(), n_timed, worst, LL_LIMIT, n_held, n_held_delivered,
      (n_held > 0) ? held_min : 0, (n_held > 0) ? held_max : 0, n_lost);
  $display(
      "%s: the scoreboard takes out PHY_DLY and the largest skew of all 18 lanes (%0d); the lanes of beat 0 have %0d, which gives a worst latency of %0d cycles",
      name, env.lane[0].max_skew(), beat_skew, worst_beat);
  if (n_timed == 0) tb_error("no LL message of A was timed");
endfunction

// Each kind of offer ran at least once where it was aimed
function void offer_coverage(string name);
  bit train_hit;
  bit abort_hit;
  int n_abort_runs;
  int n_return_runs;
  string offsets;
  string first_taken;
  train_hit = 0;
  abort_hit = 0;
  n_abort_runs = 0;
  n_return_runs = 0;
  offsets = "";
  first_taken = "";
  foreach (offer_rounds[k]) begin
    offer_round_t r;
    r = offer_rounds[k];
    if (r.single_at != 0) begin
      offsets = {offsets, $sformatf(" %0d", int'(r.single_at) - int'(r.abort_a))};
      if (r.kind == OFFER_TRAIN && r.train != 0 && r.single_at == r.train + 1) train_hit = 1;
      if (r.single_at == r.abort_a) abort_hit = 1;
    end
    if (r.kind == OFFER_ABORT_RUN && r.run_first + 8 <= r.abort_a &&
        r.run_last >= r.abort_a + RUN_AFTER)
      n_abort_runs++;
    if (r.kind == OFFER_RETURN_RUN && r.run_first + 64 <= r.flits_a &&
        r.run_last >= r.flits_a + RUN_AFTER) begin
      n_return_runs++;
      foreach (offer_accepted_at[i])
      if (offer_accepted_at[i] >= r.abort_a && offer_accepted_at[i] <= r.run_last) begin
        first_taken = {
          first_taken, $sformatf(" %0d", int'(offer_accepted_at[i]) - int'(r.flits_a))
        };
        break;
      end
    end
  end
  $display(
      "RESULT %s: %0d retrains, single offers at%s cycles after the abort, %0d runs across the abort, %0d across the first flit (first message taken at%s cycles from the first flit)",
      name, offer_rounds.size(), offsets, n_abort_runs, n_return_runs, first_taken);
  if (!train_hit) tb_error("no offer in the cycle after the training words");
  if (!abort_hit) tb_error("no single offer in the abort cycle");
  if (n_abort_runs == 0) tb_error("no run of offers across an abort");
  if (n_return_runs == 0) tb_error("no run of offers across the return of flits");
endfunction

task retrain_ll_offer(bit x8);
  string name;
  int slot;
  int length;
  int end_offset;
  int plan_kind[$];
  int plan_offset[$];
  bit [31:0] start_count[2];
  bit [31:0] end_count[2];
  offer_round_t r;

  name = x8 ? "retrain_ll_offer_x8" : "retrain_ll_offer";
  slot = x8 ? 8 : 4;
  setup(0);
  env.bring_up(2, x8);
  env.track_link_down();
  traffic(0, 1, 1, 1);
  env.lls[0].en = 0;
  env.lls[1].rate_pct = 10;
  for (int i = 0; i < 2; i++) env.ll_sb[i].drops_are_retrains = 1;
  read_both(REG_CNT_RETRAIN, start_count);

  offer_on = 1;
  offer_background = 1;
  offer_kind = OFFER_NONE;
  fork
    offer_drive_hook();
    offer_watch_hook();
  join_none
  env.cycles(2000);

  // The first retrain also gives the delay from the write to the abort and the retrain length
  offer_round(0, OFFER_TRAIN, 0, slot);
  if (offer_rounds.size() == 0) return;
  r = offer_rounds[0];
  offer_abort_delay = int'(r.abort_a - r.write);
  length = int'(r.flits_a - r.abort_a);
  $display("CTRL write to abort %0d cycles, abort to first flit %0d cycles", offer_abort_delay,
           length);

  end_offset = int'(r.end_words - r.abort_a);
  plan_kind = '{OFFER_AIMED, OFFER_AFTER_ABORT, OFFER_ABORT_RUN, OFFER_AFTER_ABORT,
                OFFER_AFTER_ABORT, OFFER_RETURN_RUN, OFFER_AFTER_ABORT, OFFER_AFTER_ABORT,
                OFFER_ABORT_RUN, OFFER_AFTER_ABORT, OFFER_AFTER_ABORT, OFFER_RETURN_RUN,
                OFFER_AFTER_ABORT, OFFER_AFTER_ABORT, OFFER_AFTER_ABORT, OFFER_TRAIN};
  plan_offset = '{0, 1, 0, 3, 4, 0, slot + 1, length / 8, 0, length / 4, end_offset + 1, 0,
                  length / 2, 3 * length / 4, length - UP_EDGE - 1, 0};
  foreach (plan_kind[k]) offer_round(k + 1, plan_kind[k], plan_offset[k], slot);

  offer_background = 0;
  finish_traffic(0, 0, 0);
  offer_on = 0;
  offer_check(name, x8);
  offer_coverage(name);
  expect_no_link_down(name);
  check_no_fresh_aborts(name);
  read_both(REG_CNT_RETRAIN, end_count);
  for (int i = 0; i < 2; i++)
    if (end_count[i] - start_count[i] != 32'(offer_rounds.size()))
      tb_error($sformatf("CNT_RETRAIN of %s moved by %0d in %0d retrains", env.side_name[i],
                         end_count[i] - start_count[i], offer_rounds.size()));
endtask
