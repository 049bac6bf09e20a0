localparam int LLV_COMMIT = 0;
localparam int LLV_CORRECTED = 1;
localparam int LLV_BAD = 2;
localparam int LLV_ABORTED = 3;

localparam int KEY_FREE = 0;
localparam int KEY_OPEN = 1;
localparam int KEY_FINAL_DUE = 2;
localparam int KEY_FINAL_MAY = 3;

class kd_ll_msg;
  static int unsigned next_uid;
  int unsigned uid;
  bit [7:0] tag;
  int len;
  byte unsigned data[56];
  longint unsigned t_acc;
  longint unsigned t_tx;
  bit placed;
  bit disrupted;
  int num;  // message number in its flit
  bit claimed;  // a verdict delivers it, in verdict order
  bit passable;  // some read of its flit arrived whole and correctable
  int delivered;  // commits and final copies seen
  int pos;  // LL position it was placed in: 0 for beat 0, 2 for the window
  int lat = -1;  // cut-through latency of its first copy, channel delay excluded
  longint unsigned t_copy;  // first beat of its first speculative copy, 0 when none
  int verdicts;  // verdicts for copies that carry it
  bit committed;

  function new();
    uid = next_uid++;
  endfunction
endclass

// What the receiver should do with one flit that shows an LL message raw or corrected
class kd_ll_exp;
  kd_flit_rec rec;
  kd_ll_msg msg;
  int pos;  // 0 for beat 0, 2 for the window of an x8 flit
  bit raw_ll;
  bit true_ll;
  bit [7:0] raw_tag;
  int raw_len;
  byte unsigned raw_data[56];
  int outcome;
  bit final_expected;
  bit optional;
  bit loose;  // the lane model's view of the raw flit may be wrong: any single verdict
  int index;
  longint unsigned t_copy;
  longint unsigned t_created;
endclass

// One observed output copy or verdict
class kd_ll_obs;
  longint unsigned t;
  bit is_final;
  bit [7:0] tag;
  int len;
  int index;
  byte unsigned data[56];
  bit commit;
  int reason;
endclass

// LL SCOREBOARD (one direction)
class kd_ll_sb;
  string name;
  int chan_delay;
  kd_ll_msg sent_q[$];
  kd_ll_exp arriving[$];  // flits still on their way to the receiver
  kd_ll_exp exp_spec[$];
  kd_ll_exp exp_hidden[$];
  kd_ll_exp outstanding[int];
  kd_ll_exp pend_final[int];
  kd_ll_obs stray[int];  // copies that match no flit, by index, until their verdict
  kd_ll_obs obs_spec[$];
  kd_ll_obs obs_final[$];
  kd_ll_obs obs_verdict[$];
  bit disrupt_mode;
  bit loose_mode;

  // statistics and latency
  kd_hist h_lat;
  kd_hist h_tx;
  kd_hist h_rx;
  kd_hist h_v2;
  kd_hist h_v8;
  kd_hist h_vbad;
  int unsigned n_sent;
  int unsigned n_placed;
  int unsigned n_copies;
  int unsigned n_verdicts[4];
  int unsigned n_final;
  int unsigned n_hidden;
  int unsigned n_spurious;
  int unsigned n_lost_hidden;
  int unsigned n_flushed;
  int unsigned n_committed;
  int unsigned n_missing_optional;
  int unsigned n_pad_bad;
  int unsigned n_stray;
  int unsigned n_verdicts_stray;
  int unsigned n_misread;
  int unsigned n_misread_copies;
  int unsigned n_repeats;
  int unsigned n_second_reads;
  int unsigned n_second_copies;
  int unsigned n_split_copies;
  int unsigned n_fresh_aborted;  // fresh messages from a passing flit aborted as repeats
  int unsigned n_twice_delivered;
  int unsigned n_num_bad;
  int unsigned n_replayed_committed;  // messages committed from replayed payload flits
  int unsigned n_commit_clean;  // commits from flits read with no error at all
  int unsigned n_commit_corr_other;  // commits from flits corrected outside the copy's bytes
  int unsigned n_commit_bad;  // commits the model does not allow
  int unsigned n_final_win;  // final copies of window messages
  int unsigned n_hidden_win;  // window messages only the corrected flit shows
  bit keep_placed;  // keep every placed message for the exactly-once check
  kd_ll_msg placed_q[$];

  // MESSAGE NUMBERS
  // The transmitter numbers every LL message it places, from 0 after a bring-up, and keeps counting
  // through a retrain.
  bit num_known;
  int next_num;

  // A copy aborted while the receiver's link drops is explained by the drop. When every drop of
  // the test is a retrain, only a copy of a flit that had not arrived whole may be aborted.
  longint unsigned rx_drops[$];
  bit drops_are_retrains;

  function new(string name);
    this.name = name;
    h_lat = new({name, " LL latency"});
    h_tx = new({name, " LL accept to tx pins"});
    h_rx = new({name, " LL rx pins to output"});
    h_v2 = new({name, " verdict latency (<=2 errors per codeword)"});
    h_v8 = new({name, " verdict latency (3 or more errors per codeword, correctable)"});
    h_vbad = new({name, " verdict latency (uncorrectable)"});
  endfunction

  // LL source handshake
  function void accepted(kd_ll_msg m);
    if (disrupt_mode) m.disrupted = 1;
    sent_q.push_back(m);
    n_sent++;
  endfunction

  // The receiving adapter was reset: its copies end without a verdict, and flits on their way to it
  // make none
  function void receiver_reset();
    disrupt();
    arriving = {};
    stray.delete();
    exp_spec   = {};
    exp_hidden = {};
    outstanding.delete();
    pend_final.delete();
    obs_spec = {};
    obs_final = {};
    obs_verdict = {};
  endfunction

  // The receiving adapter's link went down, for a retrain or a link-down
  function void rx_drop();
    rx_drops.push_back(tb_cycle);
    if (rx_drops.size() > 64) void'(rx_drops.pop_front());
  endfunction

  function void disrupt();
    foreach (sent_q[i]) sent_q[i].disrupted = 1;
    foreach (arriving[i]) arriving[i].optional = 1;
    foreach (exp_spec[i]) exp_spec[i].optional = 1;
    foreach (exp_hidden[i]) exp_hidden[i].optional = 1;
    foreach (outstanding[i]) outstanding[i].optional = 1;
    foreach (pend_final[i]) pend_final[i].optional = 1;
  endfunction

  // A flit left the transmitter (clean) and reached the receiver (raw)
  function void on_flit(kd_flit_rec r);
    // A flit read a second time carries the messages of its first read, placed once
    if (r.first_read != null) begin
      r.msg  = r.first_read.msg;
      r.msg2 = r.first_read.msg2;
      n_second_reads++;
      queue_exp(r, r.msg, 0);
      queue_exp(r, r.msg2, 2);
      return;
    end
    r.msg  = place(r, 0);
    r.msg2 = place(r, 2);
  endfunction

  // The message of one LL position of a flit: the next accepted message, exactly once
  function kd_ll_msg place(kd_flit_rec r, int pos);
    kd_ll_msg m;
    bit clean_ll;
    bit [31:0] desc;
    int unsigned flushed;
    int unsigned flushed_new;  // accepted since the bring-up of a restart flit
    int base;
    base = (pos == 2) ? 128 : 0;
    clean_ll = (pos == 2) ? (r.width == 1 && r.clean.win()) : r.clean.ll();
    m = null;
    flushed = n_flushed;
    flushed_new = 0;
    if (clean_ll && !r.cut) begin
      desc = r.clean.word(base / 4 + 1);
      if (desc[15:14] != 0)
        tb_error($sformatf("%s: %s: LL descriptor %08h has reserved bits set", name, r.str(), desc
                 ));
      while (sent_q.size() > 0) begin
        m = sent_q[0];
        if (msg_in_flit(m, r.clean, pos)) break;
        if (m.disrupted) begin
          void'(sent_q.pop_front());
          n_flushed++;
          if (m.t_acc >= r.restart_at) flushed_new++;
          m = null;
          continue;
        end
        tb_error($sformatf(
                 "%s: %s: LL tag %0d len %0d is not the next accepted message (tag %0d len %0d)",
                 name,
                 r.str(),
                 int'(r.clean.b[base+4]),
                 int'(r.clean.b[base+5] & 8'h3F),
                 m.tag,
                 m.len
                 ));
        m = null;
        break;
      end
      if (m == null && sent_q.size() == 0)
        tb_error($sformatf("%s: %s: LL message that was never accepted", name, r.str()));
      if (m != null) begin
        void'(sent_q.pop_front());
        m.placed = 1;
        m.pos    = pos;
        m.t_tx   = r.start;
        m.num    = int'(desc[31:16]);
        n_placed++;
        if (keep_placed) placed_q.push_back(m);
        h_tx.add(int'(m.t_tx - m.t_acc));
        for (int k = m.len; k < 56; k++)
        if (r.clean.b[base+8+k] != 0) begin
          if (n_pad_bad == 0)
            tb_error($sformatf(
                     "%s: %s: LL byte %0d beyond length %0d is %02h (reported once)",
                     name,
                     r.str(),
                     k,
                     m.len,
                     r.clean.b[base+8+k]
                     ));
          n_pad_bad++;
          break;
        end
      end
    end
    if (clean_ll)
      check_number(r, r.clean.word(base / 4 + 1), int'(n_flushed - flushed), int'(flushed_new));

    queue_exp(r, m, pos);
    return m;
  endfunction

  // The expectation is made once the receiver has read the whole flit, because a slip in the
  // meantime changes what it reads
  function void queue_exp(kd_flit_rec r, kd_ll_msg m, int pos);
    kd_ll_exp e;
    e           = new();
    e.rec       = r;
    e.msg       = m;
    e.pos       = pos;
    e.optional  = disrupt_mode || r.cut;
    e.loose     = loose_mode;
    e.t_created = tb_cycle;
    arriving.push_back(e);
  endfunction

  // Every LL flit the transmitter sends carries the next message number. A message lost in a flit
  // cut by a retrain or a link-down used its number too, whether or not the flit reached the pins,
  // so the count may skip one number per accepted message lost since the last placement. A cut flit
  // seen at the pins only moves the count on. After a bring-up only the messages lost since its
  // PARAM count.
  function void check_number(kd_flit_rec r, bit [31:0] desc, int lost, int lost_new);
    int num;
    int skip;
    num  = int'(desc[31:16]);
    // Messages of the last link never take a number of the new one. A window of the same flit
    // follows on from its beat 0.
    if (r.num_restart) begin
      r.num_restart = 0;
      num_known = 1;
      next_num  = 0;
      lost      = lost_new;
    end
    if (r.cut) begin
      if (num_known && num == next_num) next_num = (num + 1) % 65536;
      return;
    end
    skip = (num - next_num + 65536) % 65536;
    if (num_known && skip > lost) begin
      n_num_bad++;
      if (n_num_bad <= 10)
        tb_error($sformatf(
                 "%s: %s: LL message number %0d, expected %0d to %0d", name, r.str(), num,
                 next_num, (next_num + lost) % 65536));
    end
    num_known = 1;
    next_num  = (num + 1) % 65536;
  endfunction

  function void admit(kd_ll_exp e);
    kd_flit_rec r;
    bit clean_ll;
    bit raw_ll;
    bit touched;
    int base;
    r = e.rec;
    base = (e.pos == 2) ? 128 : 0;
    if (e.pos == 2) begin
      // a window copy leaves only from a flit read at x8 whose raw type and window header are those
      // of a window, with a raw descriptor that could be sent
      clean_ll = r.width == 1 && r.clean.win();
      raw_ll = r.width == 1 && r.raw.win() && desc_ok(r.raw.word(33));
      touched = r.win_touched;
    end else begin
      // a copy leaves only for a raw header of type idle, payload or split payload with the LL bit
      // set, and a raw descriptor with its reserved bits zero and a length of 1 to 56
      clean_ll = r.clean.ll();
      raw_ll = r.raw.ll() && r.raw.ftype() != FT_CONTROL && desc_ok(r.raw.word(1));
      touched = r.beat0_touched;
    end
    if (!raw_ll && !clean_ll) return;
    e.raw_ll  = raw_ll;
    e.true_ll = clean_ll;
    e.raw_tag = r.raw.b[base+4];
    e.raw_len = int'(r.raw.b[base+5] & 8'h3F);
    for (int k = 0; k < 56; k++) e.raw_data[k] = r.raw.b[base+8+k];
    e.optional = e.optional || disrupt_mode;
    e.loose = e.loose || loose_mode;
    // The lane model reads a slipped flit exactly as the receiver does, so its checks stay strict
    if (r.misread) begin
      e.loose = 0;
      n_misread++;
    end
    if (r.split) e.loose = 0;
    if (e.msg != null && r.correctable && !r.cut) e.msg.passable = 1;
    if (!r.correctable) e.outcome = LLV_BAD;
    else if (touched) e.outcome = LLV_CORRECTED;
    else e.outcome = LLV_COMMIT;
    e.final_expected = (e.outcome == LLV_CORRECTED) && clean_ll;
    if (raw_ll) begin
      if (!clean_ll) n_spurious++;
      exp_spec.push_back(e);
    end else if (r.correctable && !r.cut && delivered_before(e)) begin
      // A hidden message that was delivered before gets no verdict and no final copy
      n_repeats++;
    end else if (r.correctable) begin
      n_hidden++;
      if (e.pos == 2) n_hidden_win++;
      exp_hidden.push_back(e);
      // A lane repaired meanwhile can let the receiver read beat 0 clean, so the message may come
      // as a speculative copy instead
      if (e.loose && e.msg != null) exp_spec.push_back(clean_copy(e));
    end else begin
      n_lost_hidden++;
    end
  endfunction

  function kd_ll_exp clean_copy(kd_ll_exp e);
    kd_ll_exp c;
    c         = new();
    c.rec     = e.rec;
    c.msg     = e.msg;
    c.raw_ll  = 1;
    c.true_ll = 1;
    c.raw_tag = e.msg.tag;
    c.raw_len = e.msg.len;
    for (int k = 0; k < e.msg.len; k++) c.raw_data[k] = e.msg.data[k];
    c.outcome   = LLV_COMMIT;
    c.optional  = 1;
    c.loose     = 1;
    c.t_created = e.t_created;
    return c;
  endfunction

  // The message number in bits [31:16] may take any value
  function bit desc_ok(bit [31:0] desc);
    return desc[15:14] == 0 && desc[13:8] != 0 && int'(desc[13:8]) <= 56;
  endfunction

  function bit delivered_before(kd_ll_exp e);
    return e.true_ll && e.msg != null && e.msg.claimed;
  endfunction

  // A commit or a final copy delivers the message, at most once
  function void deliver(kd_ll_exp e, string how);
    if (e.msg == null) return;
    e.msg.delivered++;
    if (e.msg.delivered > 1) begin
      n_twice_delivered++;
      tb_error($sformatf(
               "%s: LL tag %0d number %0d delivered %0d times, now by %s (%s)",
               name,
               e.msg.tag,
               e.msg.num,
               e.msg.delivered,
               how,
               exp_str(
                   e
               )
               ));
    end
  endfunction

  function bit msg_in_flit(kd_ll_msg m, kd_flit f, int pos);
    int base;
    base = (pos == 2) ? 128 : 0;
    if (int'(f.b[base+4]) != int'(m.tag) || int'(f.b[base+5] & 8'h3F) != m.len) return 0;
    for (int k = 0; k < m.len; k++) if (f.b[base+8+k] != m.data[k]) return 0;
    return 1;
  endfunction

  // MONITOR EVENTS
  function void copy_seen(kd_ll_obs o);
    n_copies++;
    if (o.is_final) obs_final.push_back(o);
    else obs_spec.push_back(o);
  endfunction

  function void verdict_seen(kd_ll_obs o);
    n_verdicts[o.reason]++;
    obs_verdict.push_back(o);
  endfunction

  function bit copy_matches(kd_ll_exp e, kd_ll_obs o);
    int n;
    bit ok;
    ok = (o.tag == e.raw_tag && o.len == e.raw_len);
    n  = (e.raw_len > 56) ? 56 : e.raw_len;
    for (int k = 0; k < n && ok; k++) if (o.data[k] != e.raw_data[k]) ok = 0;
    // inside a disruption the receiver may have seen the flit clean (a lane repaired meanwhile)
    if (!ok && e.optional && e.msg != null) begin
      ok = (o.tag == e.msg.tag && o.len == e.msg.len);
      for (int k = 0; k < e.msg.len && ok; k++) if (o.data[k] != e.msg.data[k]) ok = 0;
      if (ok) e.raw_tag = e.msg.tag;
    end
    return ok;
  endfunction

  function string exp_str(kd_ll_exp e);
    return $sformatf(
        "tag %0d len %0d from %s, raw header %08h",
        e.raw_tag,
        e.raw_len,
        e.rec.str(),
        e.rec.raw.word(
            0
        )
    );
  endfunction

  // MATCHING, every cycle
  function void process();
    kd_ll_obs o;
    kd_ll_exp e;
    int k;

    // flits the receiver has now read whole
    while (arriving.size() > 0 && arriving[0].rec.rx_last <= tb_cycle) admit(arriving.pop_front());

    // speculative copies in flit order
    while (obs_spec.size() > 0) begin
      o = obs_spec[0];
      if (exp_spec.size() == 0) begin
        if (tb_cycle - o.t > 400) begin
          if (!disrupt_mode)
            tb_error($sformatf(
                     "%s: speculative copy tag %0d len %0d index %0d with no LL flit",
                     name,
                     o.tag,
                     o.len,
                     o.index
                     ));
          void'(obs_spec.pop_front());
          add_stray(o);
          continue;
        end
        break;
      end

      // The copy may skip a few expected copies, and any number that may be missing
      k = -1;
      for (int j = 0; j < exp_spec.size(); j++) begin
        if (copy_matches(exp_spec[j], o)) begin
          k = j;
          break;
        end
        if (j >= 3 && !exp_spec[j].optional) break;
      end

      if (k < 0) begin
        // A copy leaves before the last beat of its flit (at x8 before the flit is read whole),
        // so it waits for the flits still arriving before it counts as a stray
        if (arriving.size() > 0 && tb_cycle < o.t + 16) break;
        if (!disrupt_mode && !exp_spec[0].optional)
          tb_error($sformatf(
                   "%s: speculative copy tag %0d len %0d index %0d, expected %s",
                   name,
                   o.tag,
                   o.len,
                   o.index,
                   exp_str(
                       exp_spec[0]
                   )
                   ));
        void'(obs_spec.pop_front());
        add_stray(o);
        continue;
      end

      for (int j = 0; j < k; j++) begin
        e = exp_spec.pop_front();
        if (e.optional) n_missing_optional++;
        else begin
          tb_error($sformatf("%s: no speculative copy for %s", name, exp_str(e)));
          // the receiver may still treat it as a message only the corrected header shows
          if (e.rec.correctable && e.true_ll) begin
            int pos;
            e.optional = 1;
            pos = exp_hidden.size();
            while (pos > 0 && exp_hidden[pos-1].rec.num > e.rec.num) pos--;
            exp_hidden.insert(pos, e);
          end
        end
      end

      e = exp_spec.pop_front();
      void'(obs_spec.pop_front());
      if (outstanding.exists(o.index) || pend_final.exists(o.index))
        tb_error($sformatf(
                 "%s: index %0d reused while its earlier copy is unresolved", name, o.index));
      e.index = o.index;
      e.t_copy = o.t;
      outstanding[o.index] = e;
      if (e.rec.misread) n_misread_copies++;
      if (e.rec.first_read != null) n_second_copies++;
      if (e.rec.split) n_split_copies++;
      if (e.msg != null && !e.rec.misread && !e.rec.split) begin
        if (e.rec.first_read == null) begin
          h_lat.add(int'(o.t - e.msg.t_acc) - e.rec.chan_dly);
          if (e.msg.lat < 0) e.msg.lat = int'(o.t - e.msg.t_acc) - e.rec.chan_dly;
          if (e.msg.t_copy == 0) e.msg.t_copy = o.t;
        end
        h_rx.add(int'(o.t - e.rec.start) - e.rec.chan_dly);
      end
    end

    // expected copies that never came
    while (exp_spec.size() > 0 && tb_cycle > exp_spec[0].rec.rx_last + 400) begin
      e = exp_spec.pop_front();
      if (e.optional) n_missing_optional++;
      else tb_error($sformatf("%s: no speculative copy for %s", name, exp_str(e)));
    end

    // verdicts, in any order, each after its copy
    for (int i = 0; i < obs_verdict.size(); i++) begin
      o = obs_verdict[i];
      if (outstanding.exists(o.index) && outstanding[o.index].t_copy < o.t) begin
        e = outstanding[o.index];
        outstanding.delete(o.index);
        if (o.tag != e.raw_tag)
          tb_error($sformatf(
                   "%s: verdict index %0d tag %0d, copy was emitted with tag %0d",
                   name,
                   o.index,
                   o.tag,
                   e.raw_tag
                   ));
        check_verdict(e, o);
        obs_verdict.delete(i);
        i--;
        continue;
      end
      // A copy that matches no flit sent is never committed
      if (stray.exists(o.index) && stray[o.index].t < o.t) begin
        if (o.commit || o.reason == LLV_COMMIT)
          tb_error($sformatf(
                   "%s: commit for index %0d tag %0d, a copy that matches no flit sent",
                   name,
                   o.index,
                   o.tag
                   ));
        if (o.tag != stray[o.index].tag)
          tb_error($sformatf(
                   "%s: verdict index %0d tag %0d, copy was emitted with tag %0d",
                   name,
                   o.index,
                   o.tag,
                   stray[o.index].tag
                   ));
        n_verdicts_stray++;
        stray.delete(o.index);
        obs_verdict.delete(i);
        i--;
        continue;
      end
      drop_repeated_hidden();
      if (exp_hidden.size() > 0 && !o.commit && o.reason == LLV_CORRECTED &&
          exp_hidden[0].rec.rx_last <= o.t && !copy_waiting(
              o
          )) begin
        e = exp_hidden.pop_front();
        e.index = o.index;
        if (e.msg != null) e.msg.claimed = 1;
        if (pend_final.exists(o.index))
          tb_error($sformatf("%s: hidden-message verdict reuses index %0d", name, o.index));
        pend_final[o.index] = e;
        obs_verdict.delete(i);
        i--;
        continue;
      end
      if (tb_cycle - o.t > 400) begin
        if (!disrupt_mode)
          tb_error($sformatf(
                   "%s: verdict index %0d tag %0d commit %0d reason %0d matches no copy",
                   name,
                   o.index,
                   o.tag,
                   o.commit,
                   o.reason
                   ));
        obs_verdict.delete(i);
        i--;
      end
    end

    // hidden messages whose verdict never came
    drop_repeated_hidden();
    while (exp_hidden.size() > 0 && tb_cycle > exp_hidden[0].rec.rx_last + 400) begin
      e = exp_hidden.pop_front();
      if (e.optional) n_missing_optional++;
      else tb_error($sformatf("%s: no poison verdict for hidden LL message %s", name, exp_str(e)));
    end

    // final copies
    for (int i = 0; i < obs_final.size(); i++) begin
      o = obs_final[i];
      if (pend_final.exists(o.index)) begin
        e = pend_final[o.index];
        pend_final.delete(o.index);
        if (e.msg == null || o.tag != e.msg.tag || o.len != e.msg.len || !final_data_ok(e.msg, o))
          tb_error($sformatf(
                   "%s: final copy index %0d tag %0d len %0d differs from the message sent (%s)",
                   name,
                   o.index,
                   o.tag,
                   o.len,
                   exp_str(
                       e
                   )
                   ));
        else begin
          n_committed++;
          if (e.pos == 2) n_final_win++;
          deliver(e, "a final copy");
        end
        n_final++;
        obs_final.delete(i);
        i--;
        continue;
      end
      if (tb_cycle - o.t > 400) begin
        tb_error(
            $sformatf(
            "%s: final copy index %0d tag %0d without a poison for correction", name, o.index, o.tag
            ));
        obs_final.delete(i);
        i--;
      end
    end
    foreach (pend_final[i]) begin
      if (tb_cycle > pend_final[i].rec.rx_last + 600) begin
        if (!pend_final[i].optional)
          tb_error($sformatf("%s: no final copy for index %0d (%s)", name, i, exp_str(pend_final[i])
                   ));
        pend_final.delete(i);
        break;
      end
    end
  endfunction

  // A hidden message delivered meanwhile by another read of its flit gets no verdict
  function void drop_repeated_hidden();
    while (exp_hidden.size() > 0 && delivered_before(exp_hidden[0])) begin
      void'(exp_hidden.pop_front());
      n_repeats++;
    end
  endfunction

  // A copy that no expected flit accounts for keeps its index until its verdict
  function void add_stray(kd_ll_obs o);
    tb_note(
        $sformatf(
        "%s: copy tag %0d len %0d index %0d @%0d matches no flit", name, o.tag, o.len, o.index, o.t
        ));
    n_stray++;
    stray[o.index] = o;
  endfunction

  function bit copy_waiting(kd_ll_obs v);
    foreach (obs_spec[i]) if (obs_spec[i].index == v.index && obs_spec[i].t < v.t) return 1;
    return 0;
  endfunction

  function bit final_data_ok(kd_ll_msg m, kd_ll_obs o);
    for (int k = 0; k < m.len; k++) if (o.data[k] != m.data[k]) return 0;
    return 1;
  endfunction

  // A copy aborted in the time of a link drop, which the drop explains
  function bit drop_explains(kd_ll_exp e, kd_ll_obs o);
    foreach (rx_drops[i]) begin
      if (rx_drops[i] + 64 < e.t_copy || rx_drops[i] > o.t) continue;
      // a retrain cuts only a flit whose last beat had not arrived
      if (!drops_are_retrains || e.rec.rx_last + 16 >= rx_drops[i]) return 1;
    end
    return 0;
  endfunction

  function void check_verdict(kd_ll_exp e, kd_ll_obs o);
    bit ok;
    bit fresh_clean;
    int lat;
    // Repeats are settled in verdict order, the order in which the receiver joins the flits. Only a
    // delivered message counts: a copy aborted for a cut or a link drop does not.
    fresh_clean = e.outcome == LLV_COMMIT && e.true_ll && e.msg != null && !e.rec.cut &&
        !e.loose && !delivered_before(e);
    if (e.outcome != LLV_BAD && delivered_before(e)) begin
      e.outcome = LLV_ABORTED;
      e.final_expected = 0;
      n_repeats++;
    end
    case (e.outcome)
      LLV_COMMIT: ok = o.commit && o.reason == LLV_COMMIT;
      LLV_CORRECTED: ok = !o.commit && o.reason == LLV_CORRECTED;
      LLV_ABORTED: ok = !o.commit && o.reason == LLV_ABORTED;
      default: ok = !o.commit && o.reason == LLV_BAD;
    endcase
    // Around a link drop the copy may instead be aborted, and a flit cut at the transmit pins
    // fails at the receiver. Commit stays tied to a clean flit.
    if (e.optional && e.loose) ok = 1;
    else if (e.optional) begin
      if (!o.commit && o.reason == LLV_ABORTED) ok = 1;
      if (e.rec.cut && !o.commit) ok = 1;
      if (e.rec.cut && o.commit) ok = 0;
    end
    if (o.commit && e.outcome != LLV_COMMIT && !e.loose) ok = 0;
    if (o.commit && o.reason != LLV_COMMIT) ok = 0;
    if (!ok)
      tb_error($sformatf(
               "%s: verdict commit %0d reason %0d for index %0d, expected reason %0d for %s",
               name,
               o.commit,
               o.reason,
               o.index,
               e.outcome,
               exp_str(
                   e
               )
               ));

    // A fresh message from a flit that passed with no correction in bytes 0 to 63 is never a repeat
    if (fresh_clean && !o.commit && o.reason == LLV_ABORTED && !drop_explains(e, o)) begin
      n_fresh_aborted++;
      tb_error($sformatf(
               "%s: fresh LL tag %0d number %0d aborted as a repeat, index %0d, %s",
               name,
               e.msg.tag,
               e.msg.num,
               o.index,
               exp_str(
                   e
               )
               ));
    end

    if (e.msg != null) e.msg.verdicts++;
    if (o.commit) begin
      if (e.outcome != LLV_COMMIT || !e.rec.correctable || e.rec.cut) n_commit_bad++;
      else if (e.rec.sym_errors > 0) n_commit_corr_other++;
      else n_commit_clean++;
    end
    if (o.commit && e.msg != null) begin
      n_committed++;
      e.msg.committed = 1;
      if (e.rec.replay) n_replayed_committed++;
      e.msg.claimed = 1;
      deliver(e, "a commit");
    end
    if (!o.commit && o.reason == LLV_CORRECTED && (e.final_expected || (e.optional && e.true_ll)))
    begin
      pend_final[o.index] = e;
      if (e.msg != null) e.msg.claimed = 1;
    end
    if (o.reason != LLV_ABORTED) begin
      lat = int'(o.t - e.rec.rx_last);
      if (!e.rec.correctable) h_vbad.add(lat);
      else if (e.rec.max_cw_err <= 2) h_v2.add(lat);
      else h_v8.add(lat);
    end
  endfunction

  // Every kept message whose flit arrived whole and correctable at least once was delivered
  // exactly once, and no other kept message was delivered
  function int check_exactly_once();
    int n;
    n = 0;
    foreach (placed_q[i]) begin
      kd_ll_msg m;
      m = placed_q[i];
      if (m.disrupted) continue;
      if (m.delivered != (m.passable ? 1 : 0)) begin
        n++;
        if (n <= 10)
          tb_error($sformatf(
                   "%s: LL tag %0d number %0d delivered %0d times, its flit %s", name, m.tag,
                   m.num, m.delivered, m.passable ? "passed" : "never passed"));
      end
    end
    return n;
  endfunction

  function bit idle();
    foreach (arriving[i])
    if (arriving[i].rec.clean.ll() || arriving[i].rec.raw.ll() || arriving[i].rec.clean.win() ||
        arriving[i].rec.raw.win())
      return 0;
    return exp_spec.size() == 0 && exp_hidden.size() == 0 && outstanding.size() == 0 &&
        pend_final.size() == 0 && obs_spec.size() == 0 && obs_final.size() == 0 &&
        obs_verdict.size() == 0;
  endfunction

  function void final_check();
    foreach (outstanding[i])
    if (!outstanding[i].optional)
      tb_error($sformatf(
               "%s: copy index %0d (%s) never got a verdict", name, i, exp_str(outstanding[i])));
    foreach (exp_spec[i])
    if (!exp_spec[i].optional)
      tb_error($sformatf("%s: no speculative copy for %s", name, exp_str(exp_spec[i])));
    foreach (exp_hidden[i])
    if (!exp_hidden[i].optional)
      tb_error($sformatf("%s: no verdict for hidden message %s", name, exp_str(exp_hidden[i])));
    foreach (pend_final[i])
    if (!pend_final[i].optional) tb_error($sformatf("%s: no final copy for index %0d", name, i));
    foreach (sent_q[i])
    if (!sent_q[i].disrupted)
      tb_error($sformatf(
               "%s: accepted LL tag %0d len %0d was never sent", name, sent_q[i].tag, sent_q[i].len
               ));
    if (n_pad_bad > 1)
      tb_error($sformatf("%s: %0d flits carried nonzero LL bytes beyond the length", name, n_pad_bad
               ));
    if (obs_spec.size() + obs_final.size() + obs_verdict.size() != 0)
      tb_error($sformatf(
               "%s: %0d copies and %0d verdicts left unmatched",
               name,
               obs_spec.size() + obs_final.size(),
               obs_verdict.size()
               ));
    $display(
        "%s: %0d accepted, %0d placed, %0d copies out, verdicts commit %0d corrected %0d bad %0d aborted %0d, %0d final copies, %0d delivered, %0d hidden, %0d spurious, %0d lost in uncorrectable headers, %0d flushed",
        name, n_sent, n_placed, n_copies, n_verdicts[0], n_verdicts[1], n_verdicts[2],
        n_verdicts[3], n_final, n_committed, n_hidden, n_spurious, n_lost_hidden, n_flushed);
    $display(
        "%s: %0d LL flits read across a slip, %0d copies matching no flit (%0d with a verdict), %0d repeats",
        name, n_misread, n_stray, n_verdicts_stray, n_repeats);
    $display(
        "%s: %0d LL flits read twice whole (%0d second copies), %0d copies of flits read across a slot slip, %0d fresh messages aborted as repeats, %0d delivered twice, %0d wrong message numbers",
        name, n_second_reads, n_second_copies, n_split_copies, n_fresh_aborted,
        n_twice_delivered, n_num_bad);
  endfunction
endclass

// LL SOURCE
class kd_ll_source;
  string name;
  virtual kd_tb_if vif;
  kd_rng rng;
  kd_ll_sb sb;
  bit en;
  bit stop;
  int rate_pct;
  int limit;
  kd_ll_msg cur;
  bit [447:0] junk;
  bit [7:0] next_tag;
  int unsigned n_msgs;
  longint unsigned t_offer;

  function new(string name, virtual kd_tb_if vif, bit [63:0] seed);
    this.name = name;
    this.vif = vif;
    rng = new(seed);
    rate_pct = 5;
    limit = -1;
  endfunction

  function void drive();
    bit [447:0] d;
    if (!vif.rst_n) begin
      vif.ll_valid = 0;
      vif.ll_data = 0;
      vif.ll_tag = 0;
      vif.ll_len = 0;
      cur = null;
      return;
    end
    if (cur == null && en && !stop && (limit < 0 || n_msgs < limit) && rng.chance(
            rate_pct, 100
        )) begin
      cur = new();
      cur.tag = next_tag;
      next_tag++;
      cur.len = rng.range(1, 56);
      for (int k = 0; k < 56; k++) cur.data[k] = (k < cur.len) ? 8'(rng.below(256)) : 8'h0;
      n_msgs++;
      t_offer = tb_cycle;
      // bytes past the length carry junk, which must not reach the flit
      for (int w = 0; w < 14; w++) junk[32*w+:32] = rng.word();
    end
    vif.ll_valid = (cur != null);
    if (cur != null) begin
      d = junk;
      for (int k = 0; k < cur.len; k++) d[8*k+:8] = cur.data[k];
      vif.ll_data = d;
      vif.ll_tag  = cur.tag;
      vif.ll_len  = 6'(cur.len);
    end
  endfunction

  function void observe();
    if (!vif.rst_n) return;
    if (vif.ll_valid && vif.ll_ready) begin
      cur.t_acc = tb_cycle;
      sb.accepted(cur);
      cur = null;
    end
  endfunction

  function void local_reset();
    cur = null;
  endfunction
endclass

// LL OUTPUT MONITOR
class kd_ll_monitor;
  string name;
  virtual kd_tb_if vif;
  kd_ll_sb sb;
  kd_ll_obs open;

  // VERDICT KEYS
  // Per receive index, from the copies and verdicts at the pins alone: every speculative copy
  // gets exactly one verdict, and a final copy follows only a poison for a correction.
  int key_state[16];  // KEY_*
  longint unsigned key_t[16];
  bit relaxed;
  int unsigned n_key_checked;
  int unsigned n_spec_seen;  // speculative copies at the pins
  bit up_prev;

  function new(string name, virtual kd_tb_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void key_copy(int index, bit is_final);
    if (!is_final) begin
      if (key_state[index] == KEY_OPEN)
        tb_error($sformatf(
                 "%s: copy with index %0d while the copy of @%0d has no verdict",
                 name,
                 index,
                 key_t[index]
                 ));
      key_state[index] = KEY_OPEN;
      key_t[index] = tb_cycle;
      return;
    end
    if (key_state[index] == KEY_FINAL_DUE || key_state[index] == KEY_FINAL_MAY) begin
      key_state[index] = KEY_FREE;
      return;
    end
    if (!relaxed)
      tb_error($sformatf(
               "%s: final copy with index %0d follows no poison for a correction", name, index));
  endfunction

  function void key_verdict(int index, bit commit, int reason);
    bit corrected;
    corrected = !commit && reason == LLV_CORRECTED;
    if (key_state[index] == KEY_OPEN) begin
      key_state[index] = corrected ? KEY_FINAL_MAY : KEY_FREE;
      key_t[index] = tb_cycle;
      n_key_checked++;
      return;
    end
    if (corrected && key_state[index] != KEY_FINAL_DUE) begin
      // a message only the corrected header shows: its final copy must follow
      key_state[index] = KEY_FINAL_DUE;
      key_t[index] = tb_cycle;
      return;
    end
    tb_error($sformatf(
             "%s: verdict commit %0d reason %0d for index %0d, which has no copy awaiting one",
             name,
             commit,
             reason,
             index
             ));
  endfunction

  function void key_age();
    foreach (key_state[i]) begin
      if (key_state[i] == KEY_FINAL_MAY && tb_cycle > key_t[i] + 600) key_state[i] = KEY_FREE;
      if (key_state[i] == KEY_FINAL_DUE && tb_cycle > key_t[i] + 600) begin
        if (!relaxed)
          tb_error($sformatf(
                   "%s: no final copy for index %0d after its poison @%0d", name, i, key_t[i]));
        key_state[i] = KEY_FREE;
      end
    end
  endfunction

  function void key_final_check();
    foreach (key_state[i])
    if (key_state[i] == KEY_OPEN)
      tb_error($sformatf("%s: copy with index %0d from @%0d never got a verdict", name, i, key_t[i]
               ));
    $display("%s: %0d copies resolved by exactly one verdict at the pins", name, n_key_checked);
  endfunction

  function void observe();
    kd_ll_obs o;
    bit [255:0] d;
    // A reset of this adapter ends every copy it emitted, and no verdict follows for them
    if (!vif.rst_n) begin
      open = null;
      foreach (key_state[i]) key_state[i] = KEY_FREE;
      sb.receiver_reset();
      up_prev = 0;
      return;
    end
    if (up_prev && !vif.link_up) sb.rx_drop();
    up_prev = vif.link_up;
    key_age();
    if (vif.llo_valid) begin
      d = vif.llo_data;
      if (!vif.llo_last) begin
        if (open != null) tb_error($sformatf("%s: LL output beat 0 while a copy is open", name));
        open = new();
        open.t = tb_cycle;
        open.is_final = vif.llo_final;
        open.tag = vif.llo_tag;
        open.len = int'(vif.llo_len);
        open.index = int'(vif.llo_index);
        key_copy(open.index, open.is_final);
        if (!open.is_final) n_spec_seen++;
        for (int k = 0; k < 32; k++) open.data[k] = d[8*k+:8];
      end else begin
        if (open == null) tb_error($sformatf("%s: LL output beat 1 without beat 0", name));
        else begin
          if (tb_cycle != open.t + 1)
            tb_error($sformatf("%s: LL copy beats %0d cycles apart", name, tb_cycle - open.t));
          if (vif.llo_final != open.is_final || vif.llo_tag != open.tag ||
              int'(vif.llo_len) != open.len || int'(vif.llo_index) != open.index)
            tb_error($sformatf("%s: LL copy fields change between its beats", name));
          for (int k = 0; k < 24; k++) open.data[32+k] = d[8*k+:8];
          if (d[255:192] != 0)
            tb_error($sformatf("%s: LL beat 1 upper 8 bytes are %016h", name, d[255:192]));
          sb.copy_seen(open);
          open = null;
        end
      end
    end else if (open != null) begin
      tb_error($sformatf("%s: LL copy index %0d stopped after beat 0", name, open.index));
      open = null;
    end
    if (vif.llv_valid) begin
      o = new();
      o.t = tb_cycle;
      o.index = int'(vif.llv_index);
      o.tag = vif.llv_tag;
      o.commit = vif.llv_commit;
      o.reason = int'(vif.llv_reason);
      key_verdict(o.index, o.commit, o.reason);
      sb.verdict_seen(o);
    end
    if (vif.llv2_valid) begin
      o = new();
      o.t = tb_cycle;
      o.index = int'(vif.llv2_index);
      o.tag = vif.llv2_tag;
      o.commit = vif.llv2_commit;
      o.reason = int'(vif.llv2_reason);
      if (vif.llv_valid && vif.llv_index == vif.llv2_index)
        tb_error($sformatf("%s: both verdict lanes name index %0d", name, o.index));
      key_verdict(o.index, o.commit, o.reason);
      sb.verdict_seen(o);
    end
  endfunction
endclass
