const
  WINDOW: 2;
  ACK_MOD: 4;
  SEQ_MOD: 8;
  CHAN_CAP: 3;             -- flits in flight from A to B
  BACK_CAP: 2;             -- headers in flight from B to A
  MSGS: 4;                 -- payload flits A sends
  CTRL_FLITS: 4;
  SWITCH_SLOTS: 6;         -- slots from the first control flit to the first flit in the new mode
  REPLAY_LIMIT: 2;         -- replays without progress before a retrain is asked for
  SPURIOUS_RETRAINS: 1;    -- retrains for other causes (lost alignment) at any time

type
  seq_t: 0..SEQ_MOD-1;
  ack_t: 0..ACK_MOD-1;
  count_t: 0..MSGS;
  span_t: 0..SEQ_MOD-1;
  slots_t: 0..SWITCH_SLOTS;
  mode_t: enum { LARGE, SMALL };     -- slot space of the mode
  kind_t: enum { IDLE, PAYLOAD, CONTROL };
  phase_t: enum { STEADY, DRAIN, COUNTDOWN };

  flit_t: record
    kind: kind_t;
    mode: mode_t;           -- mode the flit was sent in
    seq: seq_t;
    packed: mode_t;         -- slot space the payload was packed for
    slots_left: slots_t;    -- control flits only
  end;

  hdr_t: record
    ack: ack_t;
    nak: boolean;
  end;

var
  -- sideband agreement, seen by both ends
  old_mode: mode_t;
  new_mode: mode_t;
  agreed: boolean;
  switched: boolean;
  spurious_left: 0..SPURIOUS_RETRAINS;

  -- transmitter at A
  taken: count_t;
  last_acked: seq_t;
  newest: seq_t;
  packed_for: array[0..WINDOW-1] of mode_t;
  replaying: boolean;
  replay_ptr: seq_t;
  stalls: 0..REPLAY_LIMIT;
  tx_mode: mode_t;
  phase: phase_t;
  slots: slots_t;           -- slots left until the switch, counting the next flit
  ctrl_sent: 0..CTRL_FLITS;

  -- receiver at B
  expected: seq_t;
  delivered: count_t;
  nak_open: boolean;
  nak_due: boolean;
  rx_mode: mode_t;
  rx_pending: boolean;
  rx_left: slots_t;         -- old-mode flits still to come before the switch
  rx_saw_ctrl: boolean;

  -- channels
  fwd_count: 0..CHAN_CAP;
  fwd: array[0..CHAN_CAP-1] of flit_t;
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
  return dist(newest, last_acked);
end;

function smaller(a: mode_t; b: mode_t): mode_t;
begin
  if a = SMALL | b = SMALL then return SMALL; else return LARGE; end;
end;

function larger(a: mode_t; b: mode_t): mode_t;
begin
  if a = LARGE | b = LARGE then return LARGE; else return SMALL; end;
end;

-- slot space for newly packed flits
function pack_mode(): mode_t;
begin
  if agreed then return smaller(old_mode, new_mode); else return tx_mode; end;
end;

-- a stored flit packed for more space than the target mode is still unacked
function large_flit_stored(): boolean;
begin
  for k := 1 to WINDOW do
    if k <= outstanding() then
      if packed_for[(last_acked + k) % WINDOW] = LARGE & new_mode = SMALL then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure push_fwd(f: flit_t);
begin
  assert fwd_count < CHAN_CAP "push into a full channel";
  fwd[fwd_count] := f;
  fwd_count := fwd_count + 1;
end;

procedure pop_fwd();
begin
  for i := 0 to CHAN_CAP - 2 do
    if i + 1 < fwd_count then
      fwd[i] := fwd[i + 1];
    end;
  end;
  fwd_count := fwd_count - 1;
  undefine fwd[fwd_count];
end;

procedure pop_back();
begin
  for i := 0 to BACK_CAP - 2 do
    if i + 1 < back_count then
      back[i] := back[i + 1];
    end;
  end;
  back_count := back_count - 1;
  undefine back[back_count];
end;

-- The switch is over for A once its last old-mode slot has gone. A retrain
-- after that comes up in the new mode.
procedure finish_switch();
begin
  agreed := false;
  switched := true;
  phase := STEADY;
  undefine slots;
  undefine ctrl_sent;
end;

-- TRANSMIT SLOT
-- Every flit A sends takes one slot. During the countdown the slot count runs
-- down and the switch happens after the last old-mode slot.

procedure send_flit(var f: flit_t);
begin
  f.mode := tx_mode;
  if f.kind = PAYLOAD & f.packed = LARGE & tx_mode = SMALL then
    error "flit packed for the larger space sent in the smaller mode";
  end;
  push_fwd(f);

  if phase = COUNTDOWN then
    slots := slots - 1;
    if slots = 0 then
      tx_mode := new_mode;
      finish_switch();
    end;
  end;
end;

-- controls still due must fit in the slots left
function payload_slot_free(): boolean;
begin
  if phase != COUNTDOWN then return true; end;
  return slots - 1 >= CTRL_FLITS - ctrl_sent;
end;

-- RECEIVE AT A: ACK AND NAK

procedure take_header(h: hdr_t);
var
  offset: span_t;
  acked: seq_t;
  ptr_pos: span_t;
begin
  offset := (h.ack + ACK_MOD - (last_acked % ACK_MOD)) % ACK_MOD;
  acked := (last_acked + offset) % SEQ_MOD;
  if offset > outstanding() then
    error "ack outside the valid range";
  end;
  if replaying then
    ptr_pos := dist(replay_ptr, last_acked);
  end;

  if offset > 0 then
    stalls := 0;
  end;
  for k := 1 to WINDOW do
    if k <= offset then
      undefine packed_for[(last_acked + k) % WINDOW];
    end;
  end;
  last_acked := acked;

  if h.nak then
    if acked = newest then
      replaying := false;
      undefine replay_ptr;
    else
      replaying := true;
      replay_ptr := seq_inc(acked);
      if stalls < REPLAY_LIMIT then stalls := stalls + 1; end;
    end;
  elsif replaying & offset >= ptr_pos then
    if acked = newest then
      replaying := false;
      undefine replay_ptr;
    else
      replay_ptr := seq_inc(acked);
    end;
  end;
end;

-- RETRAIN
-- Flits in flight are lost. Sequence numbers, the replay buffer and the
-- receiver's state survive. A retrain during a switch comes up in the larger
-- of the two modes, and the switch runs again when that is the old mode.

procedure retrain();
var
  mode: mode_t;
begin
  if agreed then
    mode := larger(old_mode, new_mode);
  else
    mode := tx_mode;
  end;
  tx_mode := mode;
  rx_mode := mode;

  fwd_count := 0;
  undefine fwd;
  back_count := 0;
  undefine back;

  rx_pending := false;
  undefine rx_left;
  rx_saw_ctrl := false;

  stalls := 0;
  if outstanding() > 0 then
    replaying := true;
    replay_ptr := seq_inc(last_acked);
  else
    replaying := false;
    undefine replay_ptr;
  end;

  if agreed then
    if mode = new_mode then
      finish_switch();
    else
      phase := DRAIN;
      undefine slots;
      undefine ctrl_sent;
    end;
  end;
end;

function all_done(): boolean;
begin
  return taken = MSGS & outstanding() = 0 & delivered = MSGS & switched;
end;

-- START

ruleset start: mode_t do
  startstate "link up"
    old_mode := start;
    if start = LARGE then new_mode := SMALL; else new_mode := LARGE; end;
    agreed := false;
    switched := false;
    spurious_left := SPURIOUS_RETRAINS;

    taken := 0;
    last_acked := SEQ_MOD - 1;
    newest := SEQ_MOD - 1;
    undefine packed_for;
    replaying := false;
    undefine replay_ptr;
    stalls := 0;
    tx_mode := start;
    phase := STEADY;
    undefine slots;
    undefine ctrl_sent;

    expected := 0;
    delivered := 0;
    nak_open := false;
    nak_due := false;
    rx_mode := start;
    rx_pending := false;
    undefine rx_left;
    rx_saw_ctrl := false;

    fwd_count := 0;
    undefine fwd;
    back_count := 0;
    undefine back;
  end;
end;

-- SIDEBAND AGREEMENT
-- Both ends learn the target mode together. The agreement can come at any
-- point of the traffic, once per run.

rule "mode agreed"
  !agreed & !switched
==>
begin
  agreed := true;
  phase := DRAIN;
end;

-- TRANSMITTER AT A

rule "start countdown"
  phase = DRAIN & !large_flit_stored() & fwd_count < CHAN_CAP
==>
var f: flit_t;
begin
  phase := COUNTDOWN;
  slots := SWITCH_SLOTS;
  ctrl_sent := 1;
  f.kind := CONTROL;
  undefine f.seq;
  undefine f.packed;
  f.slots_left := SWITCH_SLOTS;
  send_flit(f);
end;

rule "send control flit"
  phase = COUNTDOWN & ctrl_sent < CTRL_FLITS & fwd_count < CHAN_CAP
==>
var f: flit_t;
begin
  f.kind := CONTROL;
  undefine f.seq;
  undefine f.packed;
  f.slots_left := slots;
  ctrl_sent := ctrl_sent + 1;
  send_flit(f);
end;

rule "send new payload"
  fwd_count < CHAN_CAP & !replaying & taken < MSGS & outstanding() < WINDOW &
  payload_slot_free()
==>
var f: flit_t;
begin
  newest := seq_inc(newest);
  packed_for[newest % WINDOW] := pack_mode();
  f.kind := PAYLOAD;
  f.seq := newest;
  f.packed := pack_mode();
  undefine f.slots_left;
  taken := taken + 1;
  send_flit(f);
end;

rule "send replayed payload"
  fwd_count < CHAN_CAP & replaying & payload_slot_free()
==>
var f: flit_t;
begin
  f.kind := PAYLOAD;
  f.seq := replay_ptr;
  f.packed := packed_for[replay_ptr % WINDOW];
  undefine f.slots_left;
  if replay_ptr = newest then
    replaying := false;
    undefine replay_ptr;
  else
    replay_ptr := seq_inc(replay_ptr);
  end;
  send_flit(f);
end;

rule "send idle"
  fwd_count < CHAN_CAP & payload_slot_free()
==>
var f: flit_t;
begin
  f.kind := IDLE;
  undefine f.seq;
  undefine f.packed;
  undefine f.slots_left;
  send_flit(f);
end;

rule "replay timeout"
  outstanding() > 0
==>
begin
  replaying := true;
  replay_ptr := seq_inc(last_acked);
  if stalls < REPLAY_LIMIT then stalls := stalls + 1; end;
end;

rule "retrain after replays without progress"
  stalls = REPLAY_LIMIT
==>
begin
  retrain();
end;

rule "retrain for another cause"
  spurious_left > 0
==>
begin
  spurious_left := spurious_left - 1;
  retrain();
end;

-- RECEIVER AT B
-- Every arriving flit takes one slot, good or not, so the countdown runs on
-- corrupted flits too.

procedure count_slot();
begin
  if rx_pending then
    if rx_left = 0 then
      rx_mode := new_mode;
      rx_pending := false;
      undefine rx_left;
    else
      rx_left := rx_left - 1;
    end;
  end;
end;

procedure flit_failed();
begin
  if !nak_open then
    nak_open := true;
    nak_due := true;
  end;
end;

rule "receive flit"
  fwd_count > 0
==>
var f: flit_t;
begin
  f := fwd[0];
  pop_fwd();
  count_slot();

  if f.mode != rx_mode then
    -- decoded in the wrong mode: the CRC fails
    assert !rx_saw_ctrl "modes disagree after a good control flit";
    flit_failed();
  elsif f.kind = CONTROL then
    rx_saw_ctrl := true;
    if rx_pending then
      assert rx_left = f.slots_left - 1 "control flits disagree on the switch slot";
    else
      rx_pending := true;
      rx_left := f.slots_left - 1;
    end;
  elsif f.kind = PAYLOAD then
    if f.seq = expected then
      assert delivered = f.seq "payload delivered out of order or twice";
      delivered := delivered + 1;
      expected := seq_inc(expected);
      nak_open := false;
    end;
  end;
end;

rule "receive corrupted flit"
  fwd_count > 0
==>
begin
  pop_fwd();
  count_slot();
  flit_failed();
end;

-- A header equal to the one at the channel tail is left out, because A treats
-- the pair like one of them.
function same_header_at_tail(): boolean;
begin
  if back_count = 0 then return false; end;
  return back[back_count - 1].ack = ((expected + SEQ_MOD - 1) % SEQ_MOD) % ACK_MOD &
         back[back_count - 1].nak = nak_due;
end;

rule "send header"
  back_count < BACK_CAP & !same_header_at_tail()
==>
begin
  back[back_count].ack := ((expected + SEQ_MOD - 1) % SEQ_MOD) % ACK_MOD;
  back[back_count].nak := nak_due;
  nak_due := false;
  back_count := back_count + 1;
end;

-- RECEIVER AT A

rule "receive header"
  back_count > 0
==>
var h: hdr_t;
begin
  h := back[0];
  pop_back();
  take_header(h);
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

invariant "modes agree outside a switch"
  rx_mode = tx_mode | rx_pending | !rx_saw_ctrl;

liveness "every payload delivered and the switch finished" all_done();

cover "switch finished with a replay in flight"
  switched & replaying & tx_mode = rx_mode & tx_mode = SMALL;

cover "retrain during the drain with a large flit stored"
  agreed & phase = DRAIN & large_flit_stored() & spurious_left = 0;

cover "all four control flits lost"
  switched & rx_mode != tx_mode & !rx_pending;
