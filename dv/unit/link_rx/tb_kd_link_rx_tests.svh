// Scenarios of the receive link testbench, included in tb_kd_link_rx.

// Error with a chosen value that the decoder corrects, or reports as it chooses
function automatic void hit(flit_c f, int mode, int pos, byte unsigned value);
  f.err_mode = mode;
  f.add_error(pos, value);
  if (mode == ERR_CORR) begin
    f.fix_pos.push_back(pos);
    f.fix_val.push_back(value);
  end
endfunction

function automatic flit_c with_errors(flit_c f, int mode, int positions[$]);
  f.corrupt(mode, positions);
  return f;
endfunction

// Payload flit with its sequence number, from the packer
function automatic flit_c next_payload(int fec, bit with_ll, int seq);
  flit_c f = packed_flit(fec, with_ll, seq);
  if (f.ftype != FT_PAYLOAD) $fatal(1, "packer found nothing to send for sequence %0d", seq);
  return f;
endfunction

// ACCEPTANCE, HEADERS AND SEGMENT WALK
task automatic run_unpack();
  flit_c s0;
  flit_c s1;
  flit_c s2;
  flit_c f;
  flit_c p[16];
  kd_mode_t mode;
  int seq;

  // Class 2 ends a message in beat 1 with a fill and a spill, then a one-word
  // message follows: three lines of one class from one beat.
  s0 = new();
  s0.fec = 0;
  s0.ftype = FT_PAYLOAD;
  s0.seq = 0;
  s0.segs.push_back(bulk_seg(2, 1, 1, 21, 2));
  s0.segs.push_back(bulk_seg(2, 1, 1, 1, 0));
  s0.segs.push_back(null_seg(6));
  s0.segs.push_back(bulk_seg(4, 1, 0, 16, 3));
  s0.segs.push_back(bulk_seg(5, 1, 1, 2, 1));
  s0.segs.push_back(null_seg(10));

  // Sent at 16 parity with two headers in beat 3; its replay at 8 parity adds
  // a pad header there, three in one beat.
  s1 = new();
  s1.fec = 2;
  s1.ftype = FT_PAYLOAD;
  s1.seq = 1;
  s1.segs.push_back(bulk_seg(4, 0, 1, 20, 1));
  s1.segs.push_back(bulk_seg(6, 1, 1, 26, 3));
  s1.segs.push_back(bulk_seg(7, 1, 1, 2, 0));
  s1.segs.push_back(bulk_seg(3, 1, 1, 2, 2));

  // LL in beat 0, bulk from word 16
  s2 = new();
  s2.fec = 1;
  s2.ftype = FT_PAYLOAD;
  s2.seq = 2;
  s2.set_ll(77, 56);
  s2.segs.push_back(bulk_seg(0, 1, 1, 40, 3));
  s2.segs.push_back(null_seg(1));

  send(clone(s0));
  send(with_errors(clone(s1), ERR_MISS, '{100}));  // NAK 1
  send(clone(s2));  // gap
  send(replay_of(s1, 1, 0));  // expected again
  send(clone(s2));
  send(clone(s2));  // duplicate
  send(idle_flit(0, 0));
  mode = '{width: WIDTH_X16, fec: FEC_P8};
  send(control_flit(0, mode, 0, 24));
  drain(2000);

  // Packed payload flits 3 to 12
  for (int k = 3; k <= 12; k++) p[k] = next_payload(k % 3, 0, k);
  send(clone(p[3]));
  send(clone(p[4]));
  send(clone(p[4]));  // duplicate
  send(clone(p[6]));  // gap: NAK 2
  send(clone(p[7]));  // gap, same episode
  send(with_errors(clone(p[5]), ERR_MISS, '{70}));  // CRC fail, same episode
  send(clone(p[5]));  // expected: episode ends
  send(clone(p[6]));
  f = clone(p[7]);
  hit(f, ERR_MISS, 2, 8'h5a);  // header hit: its ack and credit must be dropped; NAK 3
  send(f);
  send(idle_flit(1, 0));
  send(clone(p[7]));
  mode = '{width: WIDTH_X8, fec: FEC_P16};
  send(with_errors(control_flit(1, mode, 1, 23), ERR_MISS, '{9}));  // NAK 4
  send(control_flit(2, mode, 2, 22));
  send(clone(p[8]));
  send(with_errors(clone(p[9]), ERR_UNCORR, '{3, 90}));  // NAK 5
  send(with_errors(clone(p[9]), ERR_CORR, '{1, 130, 250}));
  f = clone(p[10]);
  f.corrupt(ERR_CORR, '{crc_span(f.fec), crc_span(f.fec) + 3});  // CRC word itself corrected
  f.status_delay = 30;  // slow status: the next statuses overtake it
  send(f);
  f = clone(p[11]);
  f.x8 = 1;
  send(f);
  f = clone(p[12]);
  f.x8 = 1;
  f.beat_delay = 0;
  send(f);
  drain(3000);

  // Short messages at full rate, every mode
  packer.short_pct = 90;
  seq = 13;
  for (int k = 0; k < 120; k++) begin
    f = packed_flit(k % 3, $urandom_range(0, 3) == 0, seq);
    if (f.ftype == FT_PAYLOAD) seq++;
    f.x8 = (k >= 60 && k < 80);
    send(f);
  end
  drain(20000);

  // Up to the sequence wrap, then a gap and a duplicate across it
  packer.short_pct = 40;
  while (seq < 1020) begin
    f = packed_flit($urandom_range(0, 2), 0, seq);
    if (f.ftype == FT_PAYLOAD) seq++;
    send(f);
  end
  for (int k = 0; k < 6; k++) begin
    do begin
      f = packed_flit(1, 0, (1020 + k) % 1024);
      if (f.ftype != FT_PAYLOAD) send(f);
    end while (f.ftype != FT_PAYLOAD);
    p[k] = f;
  end
  send(clone(p[0]));  // 1020
  send(clone(p[1]));  // 1021
  send(clone(p[4]));  // 0: gap across the wrap, NAK 6
  send(clone(p[2]));  // 1022
  send(clone(p[1]));  // 1021: duplicate
  send(clone(p[3]));  // 1023
  send(clone(p[3]));  // 1023: duplicate
  send(clone(p[4]));  // 0
  send(clone(p[5]));  // 1
  drain(20000);
endtask

// LL VERDICTS AND FINAL COPIES
task automatic run_ll();
  flit_c f;
  flit_c p;
  int seq = 0;
  fc_ready_pct = 100;

  send(idle_flit(1, 1));  // commit
  p = next_payload(1, 1, seq++);
  send(with_errors(clone(p), ERR_CORR, '{100, 201}));  // corrected outside beat 0: commit
  send(with_errors(idle_flit(2, 1), ERR_CORR, '{28}));  // LL data corrected: poison and final copy
  send(with_errors(idle_flit(2, 1), ERR_CORR, '{4}));  // tag corrected: raw tag in the verdict
  send(with_errors(idle_flit(2, 1), ERR_CORR, '{5, 40, 63}));  // length corrected
  send(with_errors(idle_flit(1, 1), ERR_UNCORR, '{10, 11, 12}));  // bad
  p = next_payload(1, 1, seq++);
  send(with_errors(clone(p), ERR_MISS, '{10}));  // CRC fail: bad, and a NAK
  send(replay_of(p, 1, 1));

  f = idle_flit(1, 1);
  hit(f, ERR_CORR, 0, 8'h04);  // LL bit cleared: hidden message
  send(f);
  f = idle_flit(1, 0);
  hit(f, ERR_CORR, 0, 8'h04);  // LL bit set: spurious copy, poison only
  send(f);
  f = idle_flit(1, 0);
  hit(f, ERR_UNCORR, 0, 8'h04);  // spurious and uncorrectable
  send(f);
  f = idle_flit(2, 1);
  hit(f, ERR_CORR, 0, 8'h02);  // type read as control: not emitted, hidden
  send(f);
  f = idle_flit(2, 1);
  hit(f, ERR_MISCORR, 30, 8'h11);  // wrong correction in beat 0
  f.fix_pos.push_back(30);
  f.fix_val.push_back(8'h10);
  send(f);

  // A slow status overtaken by four fast ones
  f = with_errors(idle_flit(2, 1), ERR_CORR, '{150, 151, 152, 153, 154, 155});
  f.status_delay = 30;
  send(f);
  for (int k = 0; k < 4; k++) send(idle_flit(2, 1));
  f = with_errors(idle_flit(2, 1), ERR_CORR, '{9});
  f.status_delay = 24;
  send(f);
  send(with_errors(idle_flit(2, 1), ERR_CORR, '{20}));
  drain(3000);

  // Random LL traffic with errors and held final copies
  fc_ready_pct = 70;
  for (int k = 0; k < 300; k++) begin
    int r = $urandom_range(0, 99);
    int fec = $urandom_range(1, 2);
    f = idle_flit(fec, $urandom_range(0, 3) != 0);
    if (r < 20) f.corrupt_random(ERR_CORR, $urandom_range(1, 6));
    else if (r < 25) f.corrupt_random(ERR_UNCORR, $urandom_range(1, 6));
    else if (r < 28) f.corrupt_random(ERR_MISS, 1);
    else if (r < 30) f.corrupt_random(ERR_MISCORR, 1);
    else if (r < 34) hit(f, ERR_CORR, 0, 8'h04);
    f.status_delay = ($urandom_range(0, 4) == 0) ? $urandom_range(12, 30) : $urandom_range(1, 6);
    f.beat_delay   = $urandom_range(0, 2);
    send(f);
  end
  drain(20000);
endtask

// RANDOM TRAFFIC WITH REPLAY, INIT AND RESET
task automatic run_random();
  localparam int FLITS = 3000;
  flit_c stored[int];
  flit_c f;
  int next_seq = 0;
  int replay_ptr = 0;
  int replay_end = 0;
  int replay_at = -1;
  int naks_handled = 0;
  int last_ack = -1;
  int idle_since_progress = 0;
  int fec = 0;
  bit did_init = 0;

  for (int i = 0; i < FLITS; i++) begin
    int acked;
    int unacked;
    int r;

    if (i % 150 == 0) fec = $urandom_range(0, 2);
    ready_pct = (i >= 500 && i < 800) ? 12 : 80;

    // Reset in mid-traffic
    if (i == 2200) begin
      do_reset(reset_cycles);
      resets_done++;
      crc_fail_seen = 0;
      uncorr_seen = 0;
      corr_symbols_seen = 0;
      poison_seen = 0;
      naks_sent = 0;
      naks_shared = 0;
      model.crc_fails = 0;
      model.uncorrs = 0;
      model.corr_symbols = 0;
      model.poisons = 0;
      model.naks = 0;
      stored.delete();
      next_seq = 0;
      replay_ptr = 0;
      replay_end = 0;
      replay_at = -1;
      last_ack = -1;
      naks_handled = 0;
    end

    // Acks, NAKs and the replay timer
    acked   = o_local_ack_valid ? int'(o_local_ack) : -1;
    unacked = (next_seq - (acked + 1) + 1024) % 1024;

    // Link-down and init once every placed message has been delivered
    if (i >= 1100 && !did_init) begin
      packer.no_new = 1;
      if (!packer.busy() && unacked == 0 && replay_ptr == replay_end) begin
        drain(20000);
        i_init <= 1'b1;
        @(posedge i_clk);
        i_init <= 1'b0;
        @(posedge i_clk);
        model.init();
        packer.no_new = 0;
        foreach (consumed[c]) begin
          consumed[c] = 0;
          packer.placed_lines[c] = 0;
        end
        stored.delete();
        next_seq = 0;
        replay_ptr = 0;
        replay_end = 0;
        replay_at = -1;
        last_ack = -1;
        acked = -1;
        unacked = 0;
        did_init = 1;
        inits_done++;
      end
    end

    if (acked != last_ack) begin
      last_ack = acked;
      idle_since_progress = 0;
    end else idle_since_progress++;
    if (naks_sent != naks_handled) begin
      naks_handled = naks_sent;
      replay_at = i + $urandom_range(2, 6);
    end
    if (replay_at < 0 && replay_ptr == replay_end && unacked > 0 && idle_since_progress > 40) begin
      replay_at = i;
      idle_since_progress = 0;
    end
    if (replay_at == i) begin
      replay_ptr = (acked + 1) % 1024;
      replay_end = next_seq;
      replay_at  = -1;
    end

    // Next flit
    if (replay_ptr != replay_end) begin
      f = replay_of(stored[replay_ptr], fec, $urandom_range(0, 1));
      replay_ptr = (replay_ptr + 1) % 1024;
    end else if ($urandom_range(0, 99) < 15) begin
      // Idle without an LL message, which the decoder sends as beat 0 alone
      f = idle_flit(fec, 0);
    end else if ($urandom_range(0, 99) < 2) begin
      kd_mode_t mode;
      mode = '{width: kd_width_e'($urandom_range(0, 1)), fec: kd_fec_e'($urandom_range(0, 2))};
      f = control_flit(fec, mode, $urandom_range(0, 3), $urandom_range(21, 24));
    end else if (unacked < REPLAY_FLITS) begin
      f = packed_flit(fec, $urandom_range(0, 2) == 0, next_seq);
      if (f.ftype == FT_PAYLOAD) begin
        stored[next_seq] = f;
        next_seq = (next_seq + 1) % 1024;
      end
    end else begin
      f = idle_flit(fec, $urandom_range(0, 2) == 0);
    end

    // Errors and decoder timing
    r = $urandom_range(0, 999);
    if (f.fec == 0) begin
      if (r < 25) f.corrupt_random(ERR_MISS, 1);
    end else begin
      if (r < 120) f.corrupt_random(ERR_CORR, $urandom_range(1, 8));
      else if (r < 140) f.corrupt_random(ERR_UNCORR, $urandom_range(1, 8));
      else if (r < 155) f.corrupt_random(ERR_MISS, 1);
      else if (r < 165) f.corrupt_random(ERR_MISCORR, 1);
    end
    f.cut = ($urandom_range(0, 199) == 0);
    f.status_delay = ($urandom_range(0, 4) == 0) ? $urandom_range(10, 30) : $urandom_range(1, 6);
    f.beat_delay = $urandom_range(0, 2);
    f.x8 = (i >= 1300 && i < 1600);
    send(f);
  end
  drain(40000);
endtask

// FLITS READ TWICE WHOLE
// A slip of every lane by a whole flit slot repeats the flit before it. Both reads carry one message
// number, so the read joined second is aborted and has no final copy, payload and idle flits alike.
// A replayed flit carries a fresh message, which commits.
int want_delivered[$];

function automatic flit_c repeat_case(flit_c f, int want);
  f.want_repeat = want;
  return f;
endfunction

task automatic check_delivered();
  foreach (want_delivered[k]) begin
    int id = want_delivered[k];
    if (!model.deliveries.exists(id)) fail($sformatf("message %0d never delivered", id));
  end
  want_delivered.delete();
endtask

task automatic run_repeat();
  flit_c p;
  flit_c q;
  flit_c f;
  flit_c stored[$];
  int seq = 0;
  int want_repeats = 0;
  int replay_commits;
  fc_ready_pct = 100;

  for (int width = 0; width < 2; width++) begin
    for (int fec = 0; fec < 3; fec++) begin
      // Payload with LL, clean
      p = next_payload(fec, 1, seq++);
      p.x8 = width;
      send(repeat_case(clone(p), 0));
      send(repeat_case(clone(p), 1));
      want_repeats++;

      // Without LL: the bulk is delivered once
      p = next_payload(fec, 0, seq++);
      p.x8 = width;
      send(clone(p));
      send(clone(p));

      // Idle with LL: delivered once
      p = idle_flit(fec, 1);
      p.x8 = width;
      send(repeat_case(clone(p), 0));
      send(repeat_case(clone(p), 1));
      want_repeats++;

      // A repeat between two idle flits, then the next number
      p = next_payload(fec, 1, seq++);
      p.x8 = width;
      send(clone(p));
      send(idle_flit(fec, 0));
      send(repeat_case(clone(p), 1));
      want_repeats++;
      p = next_payload(fec, 1, seq++);
      p.x8 = width;
      send(repeat_case(clone(p), 0));

      // The first read fails its CRC, so the second one delivers
      p = idle_flit(fec, 1);
      p.x8 = width;
      send(with_errors(clone(p), ERR_MISS, '{40}));
      send(repeat_case(clone(p), 0));
      want_delivered.push_back(p.msg_id);

      if (fec == 0) continue;

      // LL corrected in beat 0: a final copy for the first read only
      p = next_payload(fec, 1, seq++);
      p.x8 = width;
      send(with_errors(clone(p), ERR_CORR, '{30}));
      send(repeat_case(with_errors(clone(p), ERR_CORR, '{12, 150}), 1));
      want_repeats++;

      // The message number corrected in the second read, then in the first
      p = idle_flit(fec, 1);
      p.x8 = width;
      send(clone(p));
      f = clone(p);
      hit(f, ERR_CORR, 6, 8'h01);
      send(repeat_case(f, 1));
      want_repeats++;
      p = next_payload(fec, 1, seq++);
      p.x8 = width;
      f = clone(p);
      hit(f, ERR_CORR, 7, 8'h80);
      hit(f, ERR_CORR, 6, 8'h3c);
      send(repeat_case(f, 0));
      send(repeat_case(clone(p), 1));
      want_repeats++;

      // The first read is slow and the second overtakes it: the second commits and the first,
      // corrected on the slow path, is aborted. Both copies carry one tag while they wait.
      for (int kind = 0; kind < 2; kind++) begin
        if (kind == 0) p = next_payload(fec, 1, seq++);
        else p = idle_flit(fec, 1);
        p.x8 = width;
        f = with_errors(clone(p), ERR_CORR, '{10, 12, 150, 152, 154, 156});
        f.status_delay = 30;
        send(repeat_case(f, 1));
        send(repeat_case(clone(p), 0));
        want_repeats++;
      end
    end
  end
  drain(5000);

  // NAK replay: the flit after the failing one delivers its message while its bulk is dropped, and
  // the replayed flits carry fresh messages, which commit
  replay_commits = model.ll_delivered;
  stored.delete();
  for (int k = 0; k < 3; k++) stored.push_back(next_payload(1, 1, seq++));
  send(with_errors(clone(stored[0]), ERR_MISS, '{90}));
  send(clone(stored[1]));
  send(clone(stored[2]));
  for (int k = 0; k < 3; k++) begin
    f = replay_of(stored[k], 1, 1);
    want_delivered.push_back(f.msg_id);
    send(repeat_case(f, 0));
  end

  // Timeout replay of delivered flits: bulk dropped as duplicates, fresh messages committed
  stored.delete();
  for (int k = 0; k < 3; k++) begin
    stored.push_back(next_payload(2, 1, seq++));
    send(clone(stored[k]));
  end
  for (int k = 0; k < 3; k++) begin
    f = replay_of(stored[k], 2, 1);
    want_delivered.push_back(f.msg_id);
    send(repeat_case(f, 0));
  end
  drain(5000);
  replay_commits = model.ll_delivered - replay_commits;
  check_delivered();

  // Random payload and idle traffic
  packer.short_pct = 60;
  for (int k = 0; k < 140; k++) begin
    f = packed_flit(1, 1, seq);
    if (f.ftype == FT_PAYLOAD) seq++;
    send(f);
  end
  drain(20000);

  if (model.repeats != want_repeats)
    fail($sformatf("repeated LL copies %0d, expected %0d", model.repeats, want_repeats));
  // Two of three and three replayed around the NAK, three and three replayed around the timeout
  if (replay_commits != 11)
    fail($sformatf("messages delivered around the two replays %0d, expected 11", replay_commits));
  $display("RESULT %s: repeated LL copies %0d, flits dropped %0d, messages delivered around replays %0d",
           test_name, model.repeats, model.dropped, replay_commits);
endtask

// MESSAGE NUMBERS
// Directed numbers against the window: inside it, 32 behind, far behind, far ahead, across the wrap
// and after link-up.
int number_msg[int];  // message last sent with each number

// A repeat is a second read of the message last sent with its number
function automatic flit_c numbered(int num, int want);
  flit_c f = idle_flit($urandom_range(1, 2), 1);
  f.ll_num = num;
  f.want_repeat = want;
  if (want == 1 && number_msg.exists(num)) f.msg_id = number_msg[num];
  else number_msg[num] = f.msg_id;
  return f;
endfunction

task automatic run_ll_number();
  int cases[$][2];
  fc_ready_pct = 100;
  gap_pct = 0;
  cases = '{
      '{1000, 0}, '{1000, 1}, '{990, 0}, '{990, 1}, '{969, 0}, '{969, 1},
      // 32 behind restarts the window there, so 1000 is new again and 990 with it
      '{968, 0}, '{1000, 0}, '{990, 0}, '{1000, 1}, '{968, 0}, '{968, 1},
      // far behind, then ahead by 2^15 - 1 and by 2^15
      '{500, 0}, '{501, 0}, '{500, 1}, '{33268, 0}, '{501, 0}, '{33269, 0}, '{501, 0},
      // ahead by 31 keeps the window, ahead by 32 clears it
      '{532, 0}, '{501, 1}, '{564, 0}, '{532, 0},
      // across the wrap
      '{65533, 0}, '{65534, 0}, '{65535, 0}, '{0, 0}, '{1, 0}, '{65535, 1}, '{65534, 1}, '{0, 1},
      '{65533, 1},
      // 31 behind keeps the window, 32 behind restarts it
      '{65506, 0}, '{65506, 1}, '{65505, 0}, '{2, 0}, '{65506, 0}
  };
  foreach (cases[k]) send(numbered(cases[k][0], cases[k][1]));
  drain(5000);

  // Out of order inside the window: a slow read of 10 after 11 to 25
  for (int n = 11; n <= 25; n++) send(numbered(n + 100, 0));
  drain(5000);
  begin
    flit_c slow = numbered(110, 0);
    slow.status_delay = 30;
    slow.corrupt(ERR_CORR, '{100, 102, 104, 106, 108, 110});
    send(slow);
    for (int n = 126; n <= 140; n++) send(numbered(n, 0));
    send(numbered(110, 1));
  end
  drain(5000);

  // Link-up empties the window: a number already delivered is new afterwards
  send(numbered(7, 0));
  send(numbered(7, 1));
  drain(5000);
  i_init <= 1'b1;
  @(posedge i_clk);
  i_init <= 1'b0;
  @(posedge i_clk);
  model.init();
  send(numbered(7, 0));
  send(numbered(7, 1));
  drain(5000);
  check_delivered();
endtask

// OUT-OF-ORDER VERDICTS WITH THE DECODER NEARLY FULL
// Slow statuses overtaken by fast ones, flits read twice and failing reads, from just below the
// number wrap. Every message with a passing read is delivered once. The raw side here waits for the
// decoder model, which real lanes never do, so the decoder model stays three flits short of the 16
// slots to give each final copy time to leave before its slot is taken again.
task automatic run_ll_reorder();
  flit_c f;
  flit_c last;
  int seq = 0;
  dec_slots = 13;
  gap_pct = 0;
  fc_ready_pct = 100;
  ll_num_next = 65400;
  last = null;
  for (int k = 0; k < 900; k++) begin
    int r = $urandom_range(0, 99);
    int fec = $urandom_range(1, 2);
    if (last != null && r < 25) begin
      // read twice, the second read with its own errors
      f = clone(last);
      if ($urandom_range(0, 3) == 0) f.corrupt_random(ERR_CORR, $urandom_range(1, 4));
      else if ($urandom_range(0, 5) == 0) f.corrupt_random(ERR_UNCORR, 2);
    end else begin
      f = ($urandom_range(0, 1) == 0) ? packed_flit(fec, 1, seq) : idle_flit(fec, 1);
      if (f.ftype == FT_PAYLOAD) seq++;
      if ($urandom_range(0, 4) == 0) f.corrupt_random(ERR_CORR, $urandom_range(1, 6));
      else if ($urandom_range(0, 19) == 0) f.corrupt_random(ERR_MISS, 1);
    end
    f.status_delay = ($urandom_range(0, 3) == 0) ? $urandom_range(20, 30) : $urandom_range(1, 3);
    f.beat_delay = 0;
    last = f;
    send(f);
  end
  drain(40000);
  dec_slots = 12;
endtask

// QUICK LINK-UP
// The link goes down with copies pending and is up again at once, and flits keep coming. The
// flits held at the link-down must retire, with every verdict owed to them, within a bound.
localparam int DRAIN_LIMIT = 120;

int stale[$];
longint down_at;
bit down_watch;
bit drained_low_seen;
int max_drain_cycles;
int idle_while_draining;
int downs_done;
int held_downs;

// A held link-down ends once hold_beats raw beats have been taken during it
bit hold_down;
int hold_beats;

always @(posedge i_clk) begin
  if (hold_down && i_raw_valid && i_link_down) hold_beats--;
  if (hold_down && hold_beats <= 0) hold_down = 0;
  i_link_down <= (down_left > 0) || hold_down;
  if (down_left > 0) down_left--;
end

always @(posedge i_clk) begin
  if (!i_rst_n || tb_reset) begin
    down_watch = 0;
  end else begin
    if (i_link_down) begin
      // Copies still owed a verdict at the link-down
      stale.delete();
      foreach (model.vds[k])
      if (!(o_vd_valid && model.vds[k].index == int'(o_vd_index)))
        stale.push_back(model.vds[k].index);
      down_at = cycle;
      down_watch = 1;
      drained_low_seen = 0;
    end else if (down_watch) begin
      if (o_vd_valid) begin
        foreach (stale[k]) begin
          if (stale[k] == int'(o_vd_index)) begin
            stale.delete(k);
            break;
          end
        end
      end
      if (!o_drained) drained_low_seen = 1;
      if (o_idle) idle_while_draining++;
      if (o_drained) begin
        if (stale.size() > 0)
          fail($sformatf("drained with %0d verdicts owed from the link-down", stale.size()));
        if (cycle - down_at > max_drain_cycles) max_drain_cycles = int'(cycle - down_at);
        down_watch = 0;
        downs_done++;
        if (drained_low_seen) held_downs++;
      end else if (cycle - down_at > DRAIN_LIMIT) begin
        fail($sformatf("not drained %0d cycles after the link-down", cycle - down_at));
        down_watch = 0;
      end
    end
  end
end

task automatic run_quick_up();
  flit_c f;
  int seq = 0;
  gap_pct = 0;

  for (int round = 0; round < 24; round++) begin
    int fec = round % 3;
    fc_ready_pct = (round % 2 == 0) ? 100 : 60;
    for (int k = 0; k < 12; k++) begin
      f = packed_flit(fec, $urandom_range(0, 3) != 0, seq);
      if (f.ftype == FT_PAYLOAD) seq++;
      if (fec != 0 && $urandom_range(0, 5) == 0) f.corrupt_random(ERR_CORR, $urandom_range(1, 6));
      f.status_delay = ($urandom_range(0, 2) == 0) ? $urandom_range(12, 30) : $urandom_range(1, 4);
      f.x8 = (round >= 12 && round < 15);
      send(f);
    end
    // The cut flit takes the link down; the next flit follows right after the link-down
    f = idle_flit(fec, 1);
    f.cut = 1;
    f.x8 = (round >= 12 && round < 15);
    down_on_cut = 1;
    send(f);
    while (down_on_cut) @(posedge i_clk);
    for (int k = 0; k < 30; k++) begin
      f = packed_flit(fec, $urandom_range(0, 3) != 0, seq);
      if (f.ftype == FT_PAYLOAD) seq++;
      f.status_delay = $urandom_range(1, 6);
      send(f);
    end
  end
  drain(40000);
  // The drained flag must have dropped after most link-downs, or the case was not reached
  if (downs_done < 24 || held_downs < 12)
    fail($sformatf("link-downs drained %0d, with flits held %0d", downs_done, held_downs));
  $display("RESULT %s: link-downs %0d, with flits held %0d, longest drain %0d cycles (limit %0d), idle cycles while draining %0d",
           test_name, downs_done, held_downs, max_drain_cycles, DRAIN_LIMIT, idle_while_draining);
endtask

// LINK-UP WITH FLITS OF THE OLD LINK
// The link goes down and up again while the decoder still holds flits of the old link whose
// statuses come late. Those flits are refused: no delivery, header fields, NAK, mode switch or
// window entry, and an aborted or bad verdict for their copies. The new link reuses their message
// numbers and sequence numbers, and its flits join after the old ones.
localparam int STALE_STATUS_DELAY = 60;

int stale_joins;
always @(posedge i_clk) if (i_rst_n && dut.fix_valid && dut.u_join.stale_r[dut.fix_slot]) stale_joins++;

// A payload flit with one whole single-line message, so no message stays open across a link-up
function automatic flit_c whole_payload(int seq, int cls);
  flit_c f = new();
  f.fec = 2;
  f.ftype = FT_PAYLOAD;
  f.seq = seq;
  f.segs.push_back(bulk_seg(cls, 1, 1, 4, 3));
  f.pad_to_end();
  return f;
endfunction

task automatic run_stale_up();
  flit_c f;
  int seq;
  kd_mode_t mode;
  fc_ready_pct = 100;
  gap_pct = 0;
  mode = '{width: WIDTH_X16, fec: FEC_P16};
  seq = 0;

  for (int round = 0; round < 4; round++) begin
    // old link, decided in time
    for (int n = 0; n < 6; n++) begin
      f = numbered(n, 0);
      want_delivered.push_back(f.msg_id);
      send(f);
    end
    for (int k = 0; k < 2; k++) send(whole_payload(seq++, k));
    drain(5000);

    // old link, still in the decoder at the link-up
    for (int n = 6; n < 10; n++) begin
      f = numbered(n, -1);
      f.stale = 1;
      if (n == 8) f.corrupt_random(ERR_UNCORR, 2);
      if (n == 9 && round % 2 == 1) f.corrupt_random(ERR_CORR, 2);
      f.status_delay = STALE_STATUS_DELAY;
      send(f);
    end
    f = whole_payload(0, round % NUM_CLASSES);
    f.stale = 1;
    f.status_delay = STALE_STATUS_DELAY;
    send(f);
    f = control_flit(2, mode, 0, 20);
    f.stale = 1;
    f.status_delay = STALE_STATUS_DELAY;
    send(f);
    while (tx_q.size() > 0 || raw_cur != null) @(posedge i_clk);

    // link-down and link-up at once
    down_left = 2;
    repeat (3) @(posedge i_clk);
    if (stat_pend.size() < 6) fail("a status of the old link left before the link-up");
    i_init <= 1'b1;
    @(posedge i_clk);
    i_init <= 1'b0;
    @(posedge i_clk);
    model.init();
    foreach (consumed[c]) consumed[c] = 0;
    seq = 0;
    inits_done++;

    // new link, same numbers and sequence numbers, joined after the old flits
    for (int n = 6; n < 10; n++) begin
      f = numbered(n, 0);
      want_delivered.push_back(f.msg_id);
      f.status_delay = STALE_STATUS_DELAY + 20;
      send(f);
    end
    f = numbered(6, 1);
    f.status_delay = STALE_STATUS_DELAY + 20;
    send(f);
    for (int k = 0; k < 2; k++) begin
      f = whole_payload(seq++, k);
      f.status_delay = STALE_STATUS_DELAY + 20;
      send(f);
    end
    drain(5000);
    check_delivered();
  end
  if (stale_joins < 16)
    fail($sformatf("old flits joined after the link-up %0d, expected at least 16", stale_joins));
  $display("RESULT %s: old flits joined after the link-up %0d", test_name, stale_joins);
endtask

// LINK-UP BEHIND THE PEER
// The peer's link comes up first, so its flits arrive while i_link_down is still high. An early flit is
// decided in its turn but not delivered. It advances no sequence number and causes no NAK, while its
// header fields, control word and LL message are handled as for any flit. Once the link is up the
// first new payload flit is a gap, and its NAK brings the peer's replay from sequence 0.
localparam int EARLY_ROUNDS = 8;
localparam int EARLY_FLITS = 8;
localparam int NAK_WAIT_FLITS = 24;
localparam int NAK_RISE = 4;

bit early_checks;
bit delivery_taken;  // a delivering flit decided since init
bit gap_taken;  // a flit opening an error episode decided since init
bit nak_wait;
longint nak_wait_from;
int nak_rise_max;
int early_decided_down;
int early_decided_up;
int early_lines_out;
bit line_told;
bit ack_told;
bit nak_told;

// The decisions in flit order. The cycles from the decision of a flit that opens an episode to
// o_nak_pending are measured in every test and bounded in link_rx_early_up only.
always @(posedge i_clk) begin
  if (!i_rst_n || tb_reset) begin
    delivery_taken = 0;
    gap_taken = 0;
    nak_wait = 0;
  end else begin
    // Nothing of a link leaves ahead of its first delivery
    if (early_checks) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_cls_valid[c] && i_cls_ready[c] && !delivery_taken) begin
          early_lines_out++;
          if (!line_told)
            fail($sformatf(
                 "class %0d line before the first delivery since init, expected none (link_down %0d)",
                 c,
                 i_link_down
                 ));
          line_told = 1;
        end
      end
      if (o_local_ack_valid && !delivery_taken && !ack_told) begin
        fail($sformatf(
             "local ack %0d valid before the first delivery since init, expected no ack (link_down %0d)",
             o_local_ack,
             i_link_down
             ));
        ack_told = 1;
      end
      if (o_nak_pending && !gap_taken && !nak_told) begin
        fail($sformatf(
             "NAK pending before the first flit that opens an error episode, expected none (link_down %0d)",
             i_link_down
             ));
        nak_told = 1;
      end
    end

    if (nak_wait && o_nak_pending) begin
      if (cycle - nak_wait_from > nak_rise_max) nak_rise_max = int'(cycle - nak_wait_from);
      nak_wait = 0;
    end else if (nak_wait && cycle - nak_wait_from > NAK_RISE) begin
      if (early_checks)
        fail($sformatf(
             "no NAK pending %0d cycles after a flit that opens an error episode", NAK_RISE));
      nak_wait = 0;
    end

    if (dut.u_order.take && model.decided.size() > 0) begin
      flit_c f;
      f = model.decided.pop_front();
      if (f.early && i_link_down) early_decided_down++;
      if (f.early && !i_link_down) early_decided_up++;
      if (f.delivers) delivery_taken = 1;
      if (f.opens_episode) begin
        if (!o_nak_pending && !nak_wait) begin
          nak_wait = 1;
          nak_wait_from = cycle;
        end
        gap_taken = 1;
      end
    end

    if (i_init) begin
      delivery_taken = 0;
      gap_taken = 0;
      nak_wait = 0;
      line_told = 0;
      ack_told = 0;
      nak_told = 0;
    end
  end
end

// Header of a peer that has received nothing of this link yet
function automatic void no_ack_header(flit_c f, int k);
  f.ack = 127;
  f.nak = 0;
  f.credit_class = k % NUM_CLASSES;
  f.credit_count = 0;
endfunction

task automatic run_early_up();
  flit_c stored[$];
  flit_c f;
  kd_mode_t mode;
  int seq;
  int naks_before;
  int down_before;
  int up_before;
  int split_before;
  int meets_before;
  int rounds_split = 0;
  int rounds_between = 0;
  fc_ready_pct = 100;
  gap_pct = 0;
  early_checks = 1;
  mode = '{width: WIDTH_X16, fec: FEC_P16};

  for (int round = 0; round < EARLY_ROUNDS; round++) begin
    int fec = round % 3;
    // Raw beats of the last early flit taken before the link comes up, 0 for a fall between flits
    int fall = round % 4;
    // Sequence number of the early flit whose CRC fails: a middle one, or the last one
    int bad = (round % 2 == 0) ? 2 : 5;

    // Link down, then init with nothing in flight
    hold_beats = (fall == 0) ? 4 * EARLY_FLITS : 4 * (EARLY_FLITS - 1) + fall;
    hold_down  = 1;
    repeat (4) @(posedge i_clk);
    i_init <= 1'b1;
    @(posedge i_clk);
    i_init <= 1'b0;
    @(posedge i_clk);
    model.init();
    foreach (consumed[c]) begin
      consumed[c] = 0;
      packer.placed_lines[c] = 0;
    end
    inits_done++;
    down_before = early_decided_down;
    up_before = early_decided_up;
    split_before = split_flits;
    meets_before = fall_meets_beat0;

    // Early flits: payload 0 to 5 with an idle and a control flit among them
    seq = 0;
    stored.delete();
    for (int k = 0; k < EARLY_FLITS; k++) begin
      if (k == 2) begin
        f = idle_flit(fec, 1);
      end else if (k == 4) begin
        f = control_flit(fec, mode, 0, 20 + round);
      end else begin
        f = next_payload(fec, seq != 1, seq);
        stored.push_back(f);
        f = clone(f);
        if (seq == bad) f.corrupt(ERR_MISS, '{100});
        else if (seq == 3 && fec != 0) f.corrupt(ERR_CORR, '{100, 131});
        seq++;
      end
      no_ack_header(f, k);
      if (f.ll && f.good()) begin
        f.want_repeat = 0;
        want_delivered.push_back(f.msg_id);
      end
      f.status_delay = (k >= EARLY_FLITS - 2) ? $urandom_range(20, 30) : $urandom_range(1, 6);
      send(f);
    end

    // New flits after the link-up until the NAK of the first gap
    naks_before = naks_sent;
    for (int k = 0; k < NAK_WAIT_FLITS && naks_sent == naks_before; k++) begin
      f = packed_flit(fec, k % 3 == 0, seq);
      if (f.ftype == FT_PAYLOAD) begin
        stored.push_back(f);
        f = clone(f);
        seq++;
      end
      f.status_delay = $urandom_range(1, 6);
      send(f);
    end
    if (naks_sent == naks_before)
      fail($sformatf(
           "round %0d: no NAK within %0d flits after the link-up, expected one for the first gap (sequence 0 expected)",
           round,
           NAK_WAIT_FLITS
           ));

    // Replay from sequence 0 with no LL content, then new flits
    foreach (stored[k]) begin
      f = replay_of(stored[k], fec, 0);
      f.status_delay = $urandom_range(1, 6);
      send(f);
    end
    for (int k = 0; k < 8; k++) begin
      f = packed_flit(fec, k % 2 == 0, seq);
      if (f.ftype == FT_PAYLOAD) seq++;
      send(f);
    end
    packer.no_new = 1;
    while (packer.busy()) begin
      f = packed_flit(fec, 0, seq);
      if (f.ftype == FT_PAYLOAD) seq++;
      send(f);
    end
    packer.no_new = 0;
    drain(20000);
    check_delivered();

    if (!o_local_ack_valid || o_local_ack != kd_seq_t'(seq - 1))
      fail($sformatf(
           "round %0d: local ack %0d valid %0d after the replay, expected %0d valid 1",
           round,
           o_local_ack,
           o_local_ack_valid,
           seq - 1
           ));
    if (early_decided_down + early_decided_up - down_before - up_before != EARLY_FLITS)
      fail($sformatf(
           "round %0d: %0d early flits decided, expected %0d",
           round,
           early_decided_down + early_decided_up - down_before - up_before,
           EARLY_FLITS
           ));
    if (early_decided_up == up_before)
      fail($sformatf("round %0d: no early flit decided after the link-up", round));
    if (fall != 0 && split_flits == split_before)
      fail($sformatf("round %0d: the link-up missed the beats of the last early flit", round));
    if (fall == 0 && fall_meets_beat0 == meets_before)
      fail($sformatf(
           "round %0d: the next raw beat 0 missed the first cycle after the link-up", round));
    if (split_flits != split_before) rounds_split++;
    if (fall == 0 && fall_meets_beat0 != meets_before) rounds_between++;
  end
  early_checks = 0;
  $display(
      "RESULT %s: rounds %0d (%0d with the link-up inside a flit, %0d right before a beat 0), early flits decided with the link down %0d, after the link-up %0d, early lines out %0d",
      test_name, EARLY_ROUNDS, rounds_split, rounds_between, early_decided_down, early_decided_up,
      early_lines_out);
  $display("RESULT %s: NAK pending at most %0d cycles after the decision of a gap (limit %0d)",
           test_name, nak_rise_max, NAK_RISE);
endtask

// Type 1 flits read at x8 whose stream data at words 32 and 33 have the form of an LL window, some with
// a correction there. A type 1 flit has no window, so none of them may give a final copy or a verdict.
task automatic run_win_lookalike();
  kd_seg_hdr_t win;
  fc_ready_pct = 100;
  gap_pct = 0;
  raw_read_x8 = 1;
  win = '0;
  win.kind = SK_LL_WIN;
  win.length = 8'(WIN_WORDS);
  for (int k = 0; k < 48; k++) begin
    flit_c f = new();
    seg_c s;
    kd_ll_desc_t d;
    int first;
    f.fec = k % 3;
    f.ftype = FT_PAYLOAD;
    f.seq = k;
    f.x8 = 1;
    if (k % 2 == 1) f.set_ll($urandom_range(0, 255), $urandom_range(1, 56));
    d = '0;
    d.tag = 8'(k);
    d.length = 6'(1 + k % 56);
    d.number = LL_NUM_W'(200 + k);
    s = bulk_seg(4 + k % 4, 1, 1, 32, 3);
    first = f.bulk_start() + 1;
    s.words[SPLIT_WORD-first] = 32'(win);
    s.words[SPLIT_WORD-first+1] = 32'(d);
    f.segs.push_back(s);
    f.pad_to_end();
    if (k % 4 == 2) f.corrupt(ERR_CORR, '{4 * SPLIT_WORD + 5, 4 * SPLIT_WORD + 9});
    send(f);
  end
  drain(5000);
  raw_read_x8 = 0;
endtask

// STATUS BURSTS
// Statuses as dense as the status rule of the decoder lets them come, and every flit's beats as early
// as the decoder gives them. Short idle flits ahead of a burst empty the beat output, so that a flit
// whose CRC term takes two passes leaves at its earliest cycle while the statuses behind it hold its
// second pass back as long as the rule allows. Status delays stay within the decoder's budgets.
localparam int OFF_STATUS = 2;
localparam int FAST_STATUS = 5;
localparam int SLOW_STATUS = 22;

int burst_seq = 0;

// Corrections in one codeword, all inside the CRC span
function automatic void correct_in(flit_c f, int codeword, int count);
  int positions[$];
  while (positions.size() < count) begin
    int p;
    p = 2 * $urandom_range(0, crc_span(f.fec) / 2 - 1) + codeword;
    if (!(p inside {positions})) positions.push_back(p);
  end
  f.corrupt(ERR_CORR, positions);
endfunction

function automatic flit_c burst_flit(int fec, int corrections, int delay);
  flit_c f;
  f = packed_flit(fec, 0, burst_seq);
  if (f.ftype == FT_PAYLOAD) burst_seq = (burst_seq + 1) % 1024;
  if (corrections > 0) correct_in(f, $urandom_range(0, 1), corrections);
  f.status_delay = delay;
  f.beat_delay = 0;
  return f;
endfunction

function automatic flit_c burst_short(int fec, int delay);
  flit_c f;
  f = idle_flit(fec, 0);
  f.status_delay = delay;
  f.beat_delay = 0;
  return f;
endfunction

// Status delay of a flit with this many corrections per codeword at most
function automatic int burst_delay(int fec, int corrections);
  if (fec == 0) return $urandom_range(OFF_STATUS, OFF_STATUS + 1);
  if (corrections <= 2) return FAST_STATUS;
  return $urandom_range(FAST_STATUS + 1, SLOW_STATUS);
endfunction

task automatic run_status_burst();
  gap_pct = 0;
  fc_ready_pct = 100;
  burst_seq = 0;

  // A two-pass status with six statuses due right behind it, all at 16 parity
  for (int round = 0; round < 40; round++) begin
    int lead;
    for (int k = 0; k < 3; k++) send(burst_short(2, FAST_STATUS));
    lead = (round < 20) ? SLOW_STATUS : $urandom_range(FAST_STATUS + 1, SLOW_STATUS);
    send(burst_flit(2, $urandom_range(5, 8), lead));
    for (int k = 1; k <= 6; k++) begin
      int delay;
      delay = lead - 3 * k;
      if (delay <= FAST_STATUS) begin
        // Too early for the slow path, so a fast flit on the fast path's time
        if ($urandom_range(0, 3) == 0) send(burst_short(2, FAST_STATUS));
        else send(burst_flit(2, $urandom_range(0, 2), FAST_STATUS));
      end else if (round % 4 == 3 && k == 1) begin
        // Another two-pass status, which the rule moves out of the two cycles
        send(burst_flit(2, $urandom_range(5, 8), delay));
      end else begin
        send(burst_flit(2, $urandom_range(3, 4), delay));
      end
    end
  end
  drain(20000);

  // A slow flit holds back the fast flits behind it, and short flits work the lag off
  for (int round = 0; round < 12; round++) begin
    send(burst_flit(2, $urandom_range(5, 8), SLOW_STATUS));
    for (int k = 0; k < 8; k++) send(burst_flit(2, $urandom_range(0, 2), FAST_STATUS));
    for (int k = 0; k < 8; k++) send(burst_short(2, FAST_STATUS));
  end
  drain(20000);

  // Without FEC, short flits between payload flits at the earliest status
  for (int k = 0; k < 200; k++) begin
    if ($urandom_range(0, 2) == 0) send(burst_short(0, OFF_STATUS));
    else send(burst_flit(0, 0, burst_delay(0, 0)));
  end
  drain(20000);

  // Random flits within the budgets, 8 and 16 parity
  for (int k = 0; k < 1500; k++) begin
    int fec;
    int corrections;
    int r;
    fec = ((k / 100) % 2 == 0) ? 2 : 1;
    r = $urandom_range(0, 99);
    corrections = (r < 35) ? 0 : (r < 65) ? $urandom_range(1, 2) : (r < 85 || fec == 1) ?
        $urandom_range(3, 4) : $urandom_range(5, 8);
    if ($urandom_range(0, 99) < 25) send(burst_short(fec, burst_delay(fec, 0)));
    else send(burst_flit(fec, corrections, burst_delay(fec, corrections)));
  end
  drain(40000);
endtask
