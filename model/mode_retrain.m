const
  WINDOW: 1;
  SEQ_MOD: 2;              -- the ack carries the whole sequence number here
  CHAN_CAP: 2;             -- flits in flight per direction
  MSGS: 1;                 -- payload flits each end sends
  CTRL_FLITS: 2;
  SWITCH_SLOTS: 2;         -- slots from the first control flit to the first flit in the new mode
  LEADER: 0;

type
  end_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  span_t: 0..SEQ_MOD-1;
  count_t: 0..MSGS;
  slots_t: 0..SWITCH_SLOTS;
  mode_t: enum { LARGE, SMALL };     -- slot space of the mode
  kind_t: enum { IDLE, PAYLOAD, CONTROL };
  -- STEADY: no switch; RERUN: up after a retrain, the rerun not yet asked for
  phase_t: enum { STEADY, RERUN, DRAIN, COUNTDOWN };

  flit_t: record
    kind: kind_t;
    mode: mode_t;           -- mode the flit was sent in
    seq: seq_t;
    packed: mode_t;         -- slot space the payload was packed for
    slots_left: slots_t;    -- control flits only
    ack: seq_t;             -- header for the other direction
    nak: boolean;
  end;

  tx_t: record
    taken: count_t;
    last_acked: seq_t;
    newest: seq_t;
    packed_for: array[0..WINDOW-1] of mode_t;
    replaying: boolean;
    replay_ptr: seq_t;
    mode: mode_t;
    phase: phase_t;
    slots: slots_t;         -- slots left until the switch, counting the next flit
    ctrl_sent: 0..CTRL_FLITS;
    done: boolean;          -- sw_done: the last old-mode slot has gone
  end;

  rx_t: record
    expected: seq_t;
    delivered: count_t;
    nak_open: boolean;
    nak_due: boolean;
    mode: mode_t;
    pending: boolean;
    left: slots_t;          -- old-mode flits still to come before the switch
    saw_ctrl: boolean;
  end;

  chan_t: record
    count: 0..CHAN_CAP;
    slot: array[0..CHAN_CAP-1] of flit_t;
  end;

var
  old_mode: mode_t;
  new_mode: mode_t;
  agreed: array[end_t] of boolean;   -- the adapter has agreed to the switch
  tx: array[end_t] of tx_t;
  rx: array[end_t] of rx_t;
  chan: array[end_t] of chan_t;      -- chan[e] carries flits from e to the other end

-- HELPERS

function dist(a: seq_t; b: seq_t): span_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function seq_inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_MOD;
end;

function outstanding(e: end_t): span_t;
begin
  return dist(tx[e].newest, tx[e].last_acked);
end;

function smaller(a: mode_t; b: mode_t): mode_t;
begin
  if a = SMALL | b = SMALL then return SMALL; else return LARGE; end;
end;

function larger(a: mode_t; b: mode_t): mode_t;
begin
  if a = LARGE | b = LARGE then return LARGE; else return SMALL; end;
end;

-- An adapter reports its switch unfinished from its agreement until its
-- transmitter has sent the last old-mode slot and its receiver runs in the new mode.
function busy(e: end_t): boolean;
begin
  return agreed[e] & !(tx[e].done & rx[e].mode = new_mode);
end;

function switch_over(): boolean;
begin
  return agreed[0] & agreed[1] & !busy(0) & !busy(1);
end;

-- slot space for newly packed flits
function pack_mode(e: end_t): mode_t;
begin
  if tx[e].phase = DRAIN | tx[e].phase = COUNTDOWN then
    return smaller(old_mode, new_mode);
  else
    return tx[e].mode;
  end;
end;

function large_flit_stored(e: end_t): boolean;
begin
  for k := 1 to WINDOW do
    if k <= outstanding(e) then
      if tx[e].packed_for[(tx[e].last_acked + k) % WINDOW] = LARGE & new_mode = SMALL then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure push(e: end_t; f: flit_t);
begin
  assert chan[e].count < CHAN_CAP "push into a full channel";
  chan[e].slot[chan[e].count] := f;
  chan[e].count := chan[e].count + 1;
end;

procedure pop(e: end_t);
begin
  for i: 0..CHAN_CAP-1 do
    if i + 1 < chan[e].count then chan[e].slot[i] := chan[e].slot[i + 1]; end;
  end;
  chan[e].count := chan[e].count - 1;
  undefine chan[e].slot[chan[e].count];
end;

procedure end_countdown(e: end_t);
begin
  tx[e].phase := STEADY;
  undefine tx[e].slots;
  undefine tx[e].ctrl_sent;
end;

-- TRANSMIT SLOT

procedure send_flit(e: end_t; var f: flit_t);
begin
  f.mode := tx[e].mode;
  if f.kind = PAYLOAD & f.packed = LARGE & tx[e].mode = SMALL then
    error "flit packed for the larger space sent in the smaller mode";
  end;
  f.ack := (rx[e].expected + SEQ_MOD - 1) % SEQ_MOD;
  f.nak := rx[e].nak_due;
  rx[e].nak_due := false;
  push(e, f);

  if tx[e].phase = COUNTDOWN then
    tx[e].slots := tx[e].slots - 1;
    if tx[e].slots = 0 then
      tx[e].mode := new_mode;
      tx[e].done := true;
      end_countdown(e);
    end;
  end;
end;

function payload_slot_free(e: end_t): boolean;
begin
  if tx[e].phase != COUNTDOWN then return true; end;
  return tx[e].slots - 1 >= CTRL_FLITS - tx[e].ctrl_sent;
end;

-- ACK AND NAK AT THE TRANSMITTER OF END e

procedure take_header(e: end_t; ack: seq_t; nak: boolean);
var
  offset: span_t;
  ptr_pos: span_t;
begin
  offset := dist(ack, tx[e].last_acked);
  if offset > outstanding(e) then
    error "ack outside the valid range";
  end;
  if tx[e].replaying then
    ptr_pos := dist(tx[e].replay_ptr, tx[e].last_acked);
  end;
  for k := 1 to WINDOW do
    if k <= offset then
      undefine tx[e].packed_for[(tx[e].last_acked + k) % WINDOW];
    end;
  end;
  tx[e].last_acked := ack;

  if nak then
    if ack = tx[e].newest then
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
    else
      tx[e].replaying := true;
      tx[e].replay_ptr := seq_inc(ack);
    end;
  elsif tx[e].replaying & offset >= ptr_pos then
    if ack = tx[e].newest then
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
    else
      tx[e].replay_ptr := seq_inc(ack);
    end;
  end;
end;

-- RETRAIN
-- Both adapters exchange their switch state. While either reports an
-- unfinished switch the link comes up in the mode with the larger slot space,
-- and both run the switch again when that is the old mode. Flits in flight are
-- lost, sequence numbers, stored flits and receive state survive.

procedure retrain();
var
  mode: mode_t;
  any_busy: boolean;
  rerun: boolean;
begin
  any_busy := busy(0) | busy(1);
  rerun := false;
  if any_busy then
    mode := larger(old_mode, new_mode);
    rerun := mode != new_mode;
  elsif agreed[LEADER] then
    mode := new_mode;
  else
    mode := old_mode;
  end;

  for e: end_t do
    chan[e].count := 0;
    undefine chan[e].slot;

    tx[e].mode := mode;
    if outstanding(e) > 0 then
      tx[e].replaying := true;
      tx[e].replay_ptr := seq_inc(tx[e].last_acked);
    else
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
    end;
    end_countdown(e);

    rx[e].mode := mode;
    rx[e].pending := false;
    undefine rx[e].left;
    rx[e].saw_ctrl := false;

    if any_busy then
      -- the state merged from the busy adapter is taken by both
      agreed[e] := true;
      if rerun then
        tx[e].done := false;
        tx[e].phase := RERUN;
      else
        tx[e].done := true;
      end;
    end;
  end;
end;

function all_done(): boolean;
begin
  for e: end_t do
    if tx[e].taken != MSGS | outstanding(e) != 0 | rx[1 - e].delivered != MSGS then
      return false;
    end;
  end;
  return switch_over();
end;

-- START

ruleset start: mode_t do
  startstate "link up"
    old_mode := start;
    if start = LARGE then new_mode := SMALL; else new_mode := LARGE; end;
    for e: end_t do
      agreed[e] := false;

      tx[e].taken := 0;
      tx[e].last_acked := SEQ_MOD - 1;
      tx[e].newest := SEQ_MOD - 1;
      undefine tx[e].packed_for;
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
      tx[e].mode := start;
      tx[e].phase := STEADY;
      undefine tx[e].slots;
      undefine tx[e].ctrl_sent;
      tx[e].done := false;

      rx[e].expected := 0;
      rx[e].delivered := 0;
      rx[e].nak_open := false;
      rx[e].nak_due := false;
      rx[e].mode := start;
      rx[e].pending := false;
      undefine rx[e].left;
      rx[e].saw_ctrl := false;

      chan[e].count := 0;
      undefine chan[e].slot;
    end;
  end;
end;

ruleset e: end_t do

  -- SIDEBAND AGREEMENT
  -- The adapter that accepts the request agrees first, the requester when the
  -- acknowledge arrives, which may be never before a retrain.

  rule "accept switch"
    !agreed[0] & !agreed[1]
  ==>
  begin
    agreed[e] := true;
    tx[e].phase := DRAIN;
  end;

  rule "acknowledge arrives"
    agreed[1 - e] & !agreed[e] & tx[e].phase = STEADY
  ==>
  begin
    agreed[e] := true;
    tx[e].phase := DRAIN;
  end;

  -- the rerun is asked for shortly after the link is up again
  rule "rerun switch"
    tx[e].phase = RERUN
  ==>
  begin
    tx[e].phase := DRAIN;
  end;

  -- TRANSMITTER

  rule "start countdown"
    tx[e].phase = DRAIN & !large_flit_stored(e) & chan[e].count < CHAN_CAP
  ==>
  var f: flit_t;
  begin
    tx[e].phase := COUNTDOWN;
    tx[e].slots := SWITCH_SLOTS;
    tx[e].ctrl_sent := 1;
    f.kind := CONTROL;
    undefine f.seq;
    undefine f.packed;
    f.slots_left := SWITCH_SLOTS;
    send_flit(e, f);
  end;

  rule "send control flit"
    tx[e].phase = COUNTDOWN & tx[e].ctrl_sent < CTRL_FLITS & chan[e].count < CHAN_CAP
  ==>
  var f: flit_t;
  begin
    f.kind := CONTROL;
    undefine f.seq;
    undefine f.packed;
    f.slots_left := tx[e].slots;
    tx[e].ctrl_sent := tx[e].ctrl_sent + 1;
    send_flit(e, f);
  end;

  rule "send new payload"
    chan[e].count < CHAN_CAP & !tx[e].replaying & tx[e].taken < MSGS &
    outstanding(e) < WINDOW & payload_slot_free(e)
  ==>
  var f: flit_t;
  begin
    tx[e].newest := seq_inc(tx[e].newest);
    tx[e].packed_for[tx[e].newest % WINDOW] := pack_mode(e);
    f.kind := PAYLOAD;
    f.seq := tx[e].newest;
    f.packed := pack_mode(e);
    undefine f.slots_left;
    tx[e].taken := tx[e].taken + 1;
    send_flit(e, f);
  end;

  rule "send replayed payload"
    chan[e].count < CHAN_CAP & tx[e].replaying & payload_slot_free(e)
  ==>
  var f: flit_t;
  begin
    f.kind := PAYLOAD;
    f.seq := tx[e].replay_ptr;
    f.packed := tx[e].packed_for[tx[e].replay_ptr % WINDOW];
    undefine f.slots_left;
    if tx[e].replay_ptr = tx[e].newest then
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
    else
      tx[e].replay_ptr := seq_inc(tx[e].replay_ptr);
    end;
    send_flit(e, f);
  end;

  -- Idle flits go only into an empty channel, which keeps the state count in
  -- bounds. Payload and control flits carry acks as well.
  rule "send idle"
    chan[e].count = 0 & payload_slot_free(e)
  ==>
  var f: flit_t;
  begin
    f.kind := IDLE;
    undefine f.seq;
    undefine f.packed;
    undefine f.slots_left;
    send_flit(e, f);
  end;

  -- The timer fires only once nothing is in flight either way, which keeps the
  -- state count in bounds. The other models let it fire at any time.
  rule "replay timeout"
    outstanding(e) > 0 & chan[0].count = 0 & chan[1].count = 0
  ==>
  begin
    tx[e].replaying := true;
    tx[e].replay_ptr := seq_inc(tx[e].last_acked);
  end;

  -- RECEIVER AT END e, FLITS FROM THE OTHER END

  rule "receive flit"
    chan[1 - e].count > 0
  ==>
  var
    f: flit_t;
    good: boolean;
  begin
    f := chan[1 - e].slot[0];
    pop(1 - e);

    -- every slot counts, good or not
    if rx[e].pending then
      if rx[e].left = 0 then
        rx[e].mode := new_mode;
        rx[e].pending := false;
        undefine rx[e].left;
      else
        rx[e].left := rx[e].left - 1;
      end;
    end;
    good := f.mode = rx[e].mode;

    if !good then
      -- decoded in the wrong mode: the CRC fails
      assert !rx[e].saw_ctrl "modes disagree after a good control flit";
      if !rx[e].nak_open then
        rx[e].nak_open := true;
        rx[e].nak_due := true;
      end;
    else
      take_header(e, f.ack, f.nak);
      if f.kind = CONTROL then
        rx[e].saw_ctrl := true;
        if rx[e].pending then
          assert rx[e].left = f.slots_left - 1 "control flits disagree on the switch slot";
        else
          rx[e].pending := true;
          rx[e].left := f.slots_left - 1;
        end;
      elsif f.kind = PAYLOAD then
        if f.seq = rx[e].expected then
          assert rx[e].delivered = f.seq "payload delivered out of order or twice";
          rx[e].delivered := rx[e].delivered + 1;
          rx[e].expected := seq_inc(rx[e].expected);
          rx[e].nak_open := false;
        end;
      end;
    end;
  end;

  rule "receive corrupted flit"
    chan[1 - e].count > 0
  ==>
  begin
    pop(1 - e);
    if rx[e].pending then
      if rx[e].left = 0 then
        rx[e].mode := new_mode;
        rx[e].pending := false;
        undefine rx[e].left;
      else
        rx[e].left := rx[e].left - 1;
      end;
    end;
    if !rx[e].nak_open then
      rx[e].nak_open := true;
      rx[e].nak_due := true;
    end;
  end;

end;

-- A retrain can start at any time. The replay limit, a lost alignment and the
-- other causes are all instances.
rule "retrain"
  true
==>
begin
  retrain();
end;

-- PROPERTIES

invariant "window never exceeded"
  forall e: end_t do outstanding(e) <= WINDOW end;

invariant "modes agree outside a switch"
  forall e: end_t do
    rx[1 - e].mode = tx[e].mode | rx[1 - e].pending | !rx[1 - e].saw_ctrl
  end;

liveness "every payload delivered and the switch finished" all_done();

cover "retrain with one direction switched and the other draining"
  tx[0].done & rx[1].mode = new_mode & tx[1].phase = DRAIN & large_flit_stored(1);

cover "acceptor switched before the requester agreed"
  agreed[1] & !agreed[0] & tx[1].done;

cover "switch rerun after a retrain"
  tx[0].phase = RERUN & tx[1].phase = RERUN & new_mode = SMALL;
