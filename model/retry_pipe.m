const
  WINDOW: 2;               -- replay buffer entries (64 in the design)
  ACK_MOD: 4;              -- 2 * WINDOW values in the header ack field (128)
  SEQ_MOD: 8;              -- sequence space (1024)
  BEATS: 4;                -- beats per flit at x16
  MSGS: 2;                 -- payload flits A sends
  FWD_CAP: 2;              -- payload flits in flight from A to B
  BACK_CAP: 2;             -- headers in flight from B to A
  TIMEOUT: 3;              -- REPLAY_TIMEOUT in cycles
  REPLAY_LIMIT: 2;
  SPURIOUS_RETRAINS: 1;    -- retrains for other causes (lost alignment) at any time

type
  seq_t: 0..SEQ_MOD-1;
  ack_t: 0..ACK_MOD-1;
  span_t: 0..SEQ_MOD-1;
  entry_t: 0..WINDOW-1;
  beat_t: 0..BEATS-1;
  count_t: 0..MSGS;
  kind_t: enum { NEW, IDLE, REPLAY, INSERTED };
  -- SW_OVER stands for the countdown and the switch to the smaller slot space
  sw_state_t: enum { SW_IDLE, SW_WAIT, SW_OVER };

  -- a beat in the assembly or output stage of the packer
  stage_t: record
    valid: boolean;         -- a payload beat, new or replayed
    store: boolean;         -- a beat of a new payload flit, written to the buffer at the output stage
    seq: seq_t;
    beat: beat_t;
    cut: boolean;
  end;

  hdr_t: record
    ack: ack_t;
    nak: boolean;
  end;

var
  -- kd_retry registers
  ack_valid_r: boolean;
  ack_r: ack_t;
  nak_r: boolean;
  newest_r: seq_t;
  last_acked_r: seq_t;
  replaying_r: boolean;
  replay_ptr_r: seq_t;
  timer_r: 0..TIMEOUT;     -- saturates at TIMEOUT, which the timeout compare cannot tell apart
  stalls_r: 0..REPLAY_LIMIT - 1;
  buffer: array[entry_t] of array[beat_t] of seq_t;   -- each beat holds the sequence number of its flit
  large: array[entry_t] of boolean;   -- stored flit packed for the larger slot space

  -- packer slot engine and stages
  tx_en: boolean;
  slot_on_r: boolean;
  phase_r: beat_t;
  cur_kind: kind_t;
  cur_seq: seq_t;
  cur_cut: boolean;
  reserved_r: boolean;
  a_r: stage_t;
  o_r: stage_t;
  taken: count_t;
  sw_state: sw_state_t;
  sw_seq: seq_t;           -- newest stored flit packed for the larger space

  -- link trainer
  retrain_pending: boolean;
  spurious_left: 0..SPURIOUS_RETRAINS;

  -- receiver at B
  expected: seq_t;
  delivered: count_t;
  nak_open: boolean;
  nak_due: boolean;

  -- channels
  fwd_count: 0..FWD_CAP;
  fwd: array[0..FWD_CAP-1] of seq_t;
  back_count: 0..BACK_CAP;
  back: array[0..BACK_CAP-1] of hdr_t;

-- HELPERS

function dist(a: seq_t; b: seq_t): span_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function seq_inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_MOD;
end;

function outstanding(): span_t;
begin
  return dist(newest_r, last_acked_r);
end;

function unacked(s: seq_t): boolean;
begin
  return dist(s, last_acked_r) >= 1 & dist(s, last_acked_r) <= outstanding();
end;

function pipeline_empty(): boolean;
begin
  return !slot_on_r & !a_r.valid & !o_r.valid;
end;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.store;
  undefine s.seq;
  undefine s.beat;
  undefine s.cut;
end;

procedure push_fwd(s: seq_t);
begin
  assert fwd_count < FWD_CAP "push into a full channel";
  fwd[fwd_count] := s;
  fwd_count := fwd_count + 1;
end;

procedure pop_fwd();
begin
  for i := 0 to FWD_CAP - 2 do
    if i + 1 < fwd_count then fwd[i] := fwd[i + 1]; end;
  end;
  fwd_count := fwd_count - 1;
  undefine fwd[fwd_count];
end;

procedure pop_back();
begin
  for i := 0 to BACK_CAP - 2 do
    if i + 1 < back_count then back[i] := back[i + 1]; end;
  end;
  back_count := back_count - 1;
  undefine back[back_count];
end;

-- A buffer entry is kept while an unacked flit owns it or the current slot still
-- reads it. Otherwise its beats are undefined, so that a later read of them fails.
procedure free_entries();
var
  keep: boolean;
begin
  for e: entry_t do
    keep := false;
    for k := 1 to WINDOW do
      if k <= outstanding() & (last_acked_r + k) % WINDOW = e then keep := true; end;
    end;
    if slot_on_r & cur_kind = REPLAY & cur_seq % WINDOW = e then keep := true; end;
    if !keep then
      undefine buffer[e];
      undefine large[e];
    end;
  end;
end;

-- ONE CLOCK CYCLE OF A
-- take_hdr presents the oldest header of the back channel at the port. choice
-- is the packer's freedom at a slot decision: with a replay running, 1 inserts
-- an LL flit ahead of the stored flit; otherwise 1 sends an idle flit although
-- a new payload flit could go. sw_req is the request to switch to a mode with
-- less slot space.

procedure cycle(take_hdr: boolean; choice: boolean; sw_req: boolean; abort: boolean);
var
  hdr_valid: boolean;
  hdr: hdr_t;
  dec: boolean;
  kind: kind_t;
  new_valid: boolean;
  rp_take: boolean;
  large_new: boolean;
  big_distance: span_t;
  p_valid: boolean;
  p_seq: seq_t;
  p_beat: beat_t;
  p_kind: kind_t;
  p_cut: boolean;
  wr: boolean;
  wr_entry: entry_t;
  wr_beat: beat_t;
  offset: span_t;
  acked: seq_t;
  ack_good: boolean;
  progress: boolean;
  covers: boolean;
  taken_last: boolean;
  ptr_taken: seq_t;
  ptr_pos: span_t;
  timeout: boolean;
  replaying_nxt: boolean;
  ptr_nxt: seq_t;
  replay_start: boolean;
  a_nxt: stage_t;
  o_nxt: stage_t;
begin
  -- header at the port
  hdr_valid := false;
  if take_hdr then
    hdr_valid := true;
    hdr := back[0];
    pop_back();
  end;

  -- SLOT DECISION
  dec := !slot_on_r & tx_en & !abort;
  new_valid := false;
  rp_take := false;
  if dec then
    if replaying_r then
      if choice then
        assert !reserved_r "LL flit inserted into a reserved slot";
        kind := INSERTED;
      else
        assert unacked(replay_ptr_r) "replay takes a freed entry";
        if sw_state = SW_OVER & large[replay_ptr_r % WINDOW] then
          error "flit packed for the larger space sent in the smaller mode";
        end;
        kind := REPLAY;
        rp_take := true;
      end;
    elsif outstanding() < WINDOW & taken < MSGS & !choice then
      kind := NEW;
      new_valid := true;
      -- packed for the full space until the switch is asked for
      large_new := sw_state = SW_IDLE;
      large[seq_inc(newest_r) % WINDOW] := large_new;
    else
      kind := IDLE;
    end;
  end;

  -- PLAN STAGE: the beat read from the replay buffer in this cycle
  p_valid := false;
  if dec then
    p_valid := true;
    p_kind := kind;
    p_beat := 0;
    p_cut := false;
    if kind = REPLAY then p_seq := replay_ptr_r;
    elsif kind = NEW then p_seq := seq_inc(newest_r);
    end;
  elsif slot_on_r then
    p_valid := true;
    p_kind := cur_kind;
    p_beat := phase_r;
    p_cut := cur_cut | abort;
    if cur_kind = REPLAY | cur_kind = NEW then p_seq := cur_seq; end;
  end;

  -- OUTPUT STAGE: store a beat of a new flit
  wr := o_r.valid & o_r.store;
  if wr then
    wr_entry := o_r.seq % WINDOW;
    wr_beat := o_r.beat;
    if !isundefined(buffer[wr_entry][wr_beat]) then
      assert buffer[wr_entry][wr_beat] = o_r.seq | !unacked(buffer[wr_entry][wr_beat])
             "store overwrites an unacked flit";
    end;
  end;

  -- replay read, checked against the flit that the packer is resending
  if p_valid & p_kind = REPLAY then
    assert !(wr & wr_entry = p_seq % WINDOW & wr_beat = p_beat)
           "replay read and store collide on one buffer address";
    assert !isundefined(buffer[p_seq % WINDOW][p_beat])
           "replay reads a freed or unwritten beat";
    assert buffer[p_seq % WINDOW][p_beat] = p_seq "replay reads a beat of another flit";
  end;

  if wr then
    buffer[wr_entry][wr_beat] := o_r.seq;
  end;

  -- a payload flit is on the lanes once its last beat leaves uncut
  if o_r.valid & o_r.beat = BEATS - 1 & !o_r.cut & !abort then
    push_fwd(o_r.seq);
  end;

  -- RETRY CONTROLLER
  ack_good := false;
  progress := false;
  if ack_valid_r then
    offset := (ack_r + ACK_MOD - (last_acked_r % ACK_MOD)) % ACK_MOD;
    acked := (last_acked_r + offset) % SEQ_MOD;
    -- the design discards and counts such an ack; without CRC escapes none comes
    assert offset <= outstanding() "ack outside the valid range";
    ack_good := true;
    progress := offset != 0;
    covers := offset = outstanding();
  end;

  replaying_nxt := replaying_r;
  if replaying_r then
    taken_last := rp_take & replay_ptr_r = newest_r;
    replaying_nxt := !taken_last;
    if rp_take then ptr_taken := seq_inc(replay_ptr_r); else ptr_taken := replay_ptr_r; end;
    ptr_pos := dist(ptr_taken, last_acked_r);
    if replaying_nxt then ptr_nxt := ptr_taken; end;
  end;

  timeout := tx_en & outstanding() != 0 & timer_r >= TIMEOUT & !progress;
  replay_start := false;
  if timeout then
    replaying_nxt := true;
    ptr_nxt := seq_inc(last_acked_r);
    replay_start := true;
  end;

  -- The design compares a stale pointer when no replay runs. Only a timeout can
  -- then set replaying_nxt, and with no progress both branches give the same
  -- pointer, so the model compares only while a replay runs.
  if ack_good then
    if nak_r then
      replaying_nxt := !covers;
      ptr_nxt := seq_inc(acked);
      replay_start := !covers;
    elsif replaying_r & replaying_nxt & offset >= ptr_pos then
      replaying_nxt := !covers;
      ptr_nxt := seq_inc(acked);
    end;
  end;

  if progress | replay_start | outstanding() = 0 | !tx_en then
    timer_r := 0;
  elsif timer_r < TIMEOUT then
    timer_r := timer_r + 1;
  end;

  if progress then
    stalls_r := 0;
  elsif replay_start then
    if stalls_r + 1 >= REPLAY_LIMIT then
      stalls_r := 0;
      retrain_pending := true;
    else
      stalls_r := stalls_r + 1;
    end;
  end;

  if abort then
    if ack_good then
      replaying_nxt := !covers;
      ptr_nxt := seq_inc(acked);
    else
      replaying_nxt := outstanding() != 0;
      ptr_nxt := seq_inc(last_acked_r);
    end;
    timer_r := 0;
  end;

  -- SWITCH DRAIN
  -- The countdown starts once no stored flit packed for the larger space is
  -- unacked. A flit decided in the cycle of the request counts as well.
  if sw_state = SW_IDLE & sw_req then
    sw_state := SW_WAIT;
    if new_valid & large_new then
      sw_seq := seq_inc(newest_r);
    else
      sw_seq := newest_r;
    end;
  elsif sw_state = SW_WAIT then
    big_distance := dist(sw_seq, last_acked_r);
    if big_distance = 0 | big_distance > WINDOW then
      sw_state := SW_OVER;
      undefine sw_seq;
    end;
  end;
  if abort & sw_state = SW_WAIT then
    sw_state := SW_IDLE;
    undefine sw_seq;
  end;

  if new_valid then newest_r := seq_inc(newest_r); taken := taken + 1; end;
  if ack_good then last_acked_r := acked; end;
  replaying_r := replaying_nxt;
  if replaying_nxt then replay_ptr_r := ptr_nxt; else undefine replay_ptr_r; end;

  ack_valid_r := hdr_valid;
  if hdr_valid then
    ack_r := hdr.ack;
    nak_r := hdr.nak;
  else
    undefine ack_r;
    undefine nak_r;
  end;

  -- PACKER STAGES
  clear_stage(o_nxt);
  if a_r.valid then
    o_nxt := a_r;
    o_nxt.cut := a_r.cut | abort;
  end;
  clear_stage(a_nxt);
  if p_valid & (p_kind = NEW | p_kind = REPLAY) then
    a_nxt.valid := true;
    a_nxt.store := p_kind = NEW;
    a_nxt.seq := p_seq;
    a_nxt.beat := p_beat;
    a_nxt.cut := p_cut | abort;
  end;
  a_r := a_nxt;
  o_r := o_nxt;

  if dec then
    slot_on_r := true;
    phase_r := 1;
    cur_kind := kind;
    if kind = NEW | kind = REPLAY then cur_seq := p_seq; else undefine cur_seq; end;
    cur_cut := false;
    reserved_r := kind = INSERTED;
  elsif slot_on_r then
    if phase_r = BEATS - 1 then
      slot_on_r := false;
      undefine phase_r;
      undefine cur_kind;
      undefine cur_seq;
      undefine cur_cut;
    else
      phase_r := phase_r + 1;
      cur_cut := cur_cut | abort;
    end;
  end;
  if abort | !tx_en then reserved_r := false; end;

  -- RETRAIN: flits in flight are lost and both transmitters stop
  if abort then
    tx_en := false;
    retrain_pending := false;
    fwd_count := 0;
    undefine fwd;
    back_count := 0;
    undefine back;
  end;

  free_entries();
end;

function all_done(): boolean;
begin
  return taken = MSGS & outstanding() = 0 & delivered = MSGS;
end;

-- START

startstate "link up"
  ack_valid_r := false;
  undefine ack_r;
  undefine nak_r;
  newest_r := SEQ_MOD - 1;
  last_acked_r := SEQ_MOD - 1;
  replaying_r := false;
  undefine replay_ptr_r;
  timer_r := 0;
  stalls_r := 0;
  undefine buffer;
  undefine large;

  tx_en := true;
  slot_on_r := false;
  undefine phase_r;
  undefine cur_kind;
  undefine cur_seq;
  undefine cur_cut;
  reserved_r := false;
  clear_stage(a_r);
  clear_stage(o_r);
  taken := 0;
  sw_state := SW_IDLE;
  undefine sw_seq;

  retrain_pending := false;
  spurious_left := SPURIOUS_RETRAINS;

  expected := 0;
  delivered := 0;
  nak_open := false;
  nak_due := false;

  fwd_count := 0;
  undefine fwd;
  back_count := 0;
  undefine back;
end;

-- CLOCK OF A
-- A cycle in which a payload flit completes waits while the channel is full,
-- which stands for a channel that delivers sooner.

function completes(): boolean;
begin
  return o_r.valid & o_r.beat = BEATS - 1 & !o_r.cut;
end;

ruleset take_hdr: boolean; choice: boolean; sw_req: boolean do
  rule "clock"
    (!take_hdr | back_count > 0) &
    (!choice | (!slot_on_r & tx_en & !(replaying_r & reserved_r))) &
    (!sw_req | (sw_state = SW_IDLE & tx_en)) &
    (!completes() | fwd_count < FWD_CAP)
  ==>
  begin
    cycle(take_hdr, choice, sw_req, false);
  end;
end;

rule "clock with retrain"
  tx_en & (retrain_pending | spurious_left > 0)
==>
begin
  if !retrain_pending then spurious_left := spurious_left - 1; end;
  cycle(false, false, false, true);
end;

-- Training ends long after the pipeline has drained.
rule "retrain done"
  !tx_en & pipeline_empty()
==>
begin
  tx_en := true;
end;

-- RECEIVER AT B

rule "receive good flit"
  fwd_count > 0
==>
var
  s: seq_t;
begin
  s := fwd[0];
  pop_fwd();
  if s = expected then
    delivered := delivered + 1;
    expected := seq_inc(expected);
    nak_open := false;
  elsif dist(expected, s) >= 1 & dist(expected, s) <= WINDOW then
    -- duplicate of a delivered flit
  else
    assert nak_open "flit beyond a gap without an open error episode";
    assert dist(s, expected) >= 1 & dist(s, expected) < WINDOW "flit beyond the window";
  end;
end;

procedure flit_failed();
begin
  if !nak_open then
    nak_open := true;
    nak_due := true;
  end;
end;

rule "receive corrupted flit"
  fwd_count > 0
==>
begin
  pop_fwd();
  flit_failed();
end;

-- an idle, inserted or control flit from A that fails its CRC
rule "receive corrupted idle"
  tx_en & !nak_open
==>
begin
  flit_failed();
end;

function header_ack(): ack_t;
begin
  return ((expected + SEQ_MOD - 1) % SEQ_MOD) % ACK_MOD;
end;

-- A header equal to the one at the channel tail is left out, because A treats
-- the pair like one of them.
rule "send header"
  tx_en & back_count < BACK_CAP &
  !(back_count > 0 & back[back_count - 1].ack = header_ack() & back[back_count - 1].nak = nak_due)
==>
begin
  back[back_count].ack := header_ack();
  back[back_count].nak := nak_due;
  nak_due := false;
  back_count := back_count + 1;
end;

rule "lose header"
  back_count > 0
==>
begin
  pop_back();
end;

-- PROPERTIES

invariant "window never exceeded"
  outstanding() <= WINDOW;

invariant "replay pointer names an unacked flit"
  !replaying_r | unacked(replay_ptr_r);

invariant "every unacked flit has its written beats"
  forall k: 1..WINDOW do
    k > outstanding() |
    forall b: beat_t do
      isundefined(buffer[(last_acked_r + k) % WINDOW][b]) |
      buffer[(last_acked_r + k) % WINDOW][b] = (last_acked_r + k) % SEQ_MOD
    end
  end;

invariant "receiver never ahead of transmitter"
  dist(expected, last_acked_r) >= 1 & dist(expected, last_acked_r) <= outstanding() + 1;

liveness "every payload delivered and acked" all_done();

cover "replay of the newest flit right after its decision"
  slot_on_r & cur_kind = REPLAY & phase_r = 1 & o_r.valid & o_r.store & o_r.seq = cur_seq;

cover "ack frees the entry being read"
  slot_on_r & cur_kind = REPLAY & !unacked(cur_seq);

cover "timeout and take in one cycle"
  replaying_r & !slot_on_r & tx_en & timer_r = TIMEOUT & outstanding() != 0;

cover "switch asked for in the decision cycle of a new flit"
  sw_state = SW_WAIT & slot_on_r & phase_r = 1 & cur_kind = NEW & sw_seq = cur_seq;

cover "full window across the wrap"
  outstanding() = WINDOW & newest_r < last_acked_r;
