const
  WINDOW: 2;               -- replay buffer entries (64 in the design)
  ACK_MOD: 4;              -- 2 * WINDOW values in the header ack field (128)
  SEQ_MOD: 8;              -- sequence space (1024)
  CHAN_CAP: 2;             -- flits in flight per direction
  MSGS_A: 9;               -- payload flits A sends, enough to wrap with a full window
  MSGS_B: 1;               -- payload flits B sends
  MSGS_MAX: 9;

type
  end_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  ack_t: 0..ACK_MOD-1;
  id_t: 0..MSGS_MAX-1;
  count_t: 0..MSGS_MAX;
  span_t: 0..SEQ_MOD-1;
  kind_t: enum { IDLE, PAYLOAD };

  flit_t: record
    kind: kind_t;
    seq: seq_t;
    id: id_t;               -- payload identity, for the delivery check only
    ack: ack_t;
    nak: boolean;
  end;

  chan_t: record
    count: 0..CHAN_CAP;
    slot: array[0..CHAN_CAP-1] of flit_t;
  end;

  tx_t: record
    taken: count_t;         -- payload flits taken from the packer
    last_acked: seq_t;
    newest: seq_t;
    store: array[0..WINDOW-1] of id_t;
    replaying: boolean;
    replay_ptr: seq_t;
  end;

  rx_t: record
    expected: seq_t;
    delivered: count_t;
    nak_open: boolean;      -- error episode open, no further NAK
    nak_due: boolean;       -- next header carries the NAK
  end;

var
  tx: array[end_t] of tx_t;
  rx: array[end_t] of rx_t;
  chan: array[end_t] of chan_t;   -- chan[e] carries flits from e to the other end

-- SEQUENCE ARITHMETIC

function dist(a: seq_t; b: seq_t): span_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function seq_inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_MOD;
end;

function msgs(e: end_t): count_t;
begin
  if e = 0 then return MSGS_A; else return MSGS_B; end;
end;

function outstanding(e: end_t): span_t;
begin
  return dist(tx[e].newest, tx[e].last_acked);
end;

function header_ack(e: end_t): ack_t;
begin
  return ((rx[e].expected + SEQ_MOD - 1) % SEQ_MOD) % ACK_MOD;
end;

-- CHANNEL

procedure push(e: end_t; f: flit_t);
begin
  assert chan[e].count < CHAN_CAP "push into a full channel";
  chan[e].slot[chan[e].count] := f;
  chan[e].count := chan[e].count + 1;
end;

procedure pop(e: end_t);
begin
  for i := 0 to CHAN_CAP - 2 do
    if i + 1 < chan[e].count then
      chan[e].slot[i] := chan[e].slot[i + 1];
    end;
  end;
  chan[e].count := chan[e].count - 1;
  undefine chan[e].slot[chan[e].count];
end;

-- Every header, idle or payload, takes the receiver's current ack and any due NAK.
procedure stamp(e: end_t; var f: flit_t);
begin
  f.ack := header_ack(e);
  f.nak := rx[e].nak_due;
  rx[e].nak_due := false;
end;

function same_idle_at_tail(e: end_t): boolean;
begin
  if chan[e].count = 0 then return false; end;
  return chan[e].slot[chan[e].count - 1].kind = IDLE &
         chan[e].slot[chan[e].count - 1].ack = header_ack(e) &
         chan[e].slot[chan[e].count - 1].nak = rx[e].nak_due;
end;

-- TRANSMIT SIDE: ACK AND NAK FROM A GOOD HEADER

procedure take_header(e: end_t; ack: ack_t; nak: boolean);
var
  offset: span_t;
  acked: seq_t;
  ptr_pos: span_t;
begin
  -- ack_expand: add (ack - last_acked) mod 2W to last_acked
  offset := (ack + ACK_MOD - (tx[e].last_acked % ACK_MOD)) % ACK_MOD;
  acked := (tx[e].last_acked + offset) % SEQ_MOD;

  -- The design discards and counts an ack outside the valid range. Here one
  -- must never arrive.
  if offset > outstanding(e) then
    error "ack outside the valid range";
  end;

  if tx[e].replaying then
    ptr_pos := dist(tx[e].replay_ptr, tx[e].last_acked);
  end;

  -- free acked entries
  for k := 1 to WINDOW do
    if k <= offset then
      undefine tx[e].store[(tx[e].last_acked + k) % WINDOW];
    end;
  end;
  tx[e].last_acked := acked;

  if nak then
    -- go-back-N from the flit after the ack, also restarting a running replay
    if acked = tx[e].newest then
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
    else
      tx[e].replaying := true;
      tx[e].replay_ptr := seq_inc(acked);
    end;
  elsif tx[e].replaying & offset >= ptr_pos then
    -- an ack that passes the replay pointer moves it to the flit after the ack
    if acked = tx[e].newest then
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
    else
      tx[e].replay_ptr := seq_inc(acked);
    end;
  end;
end;

-- DONE STATE

function all_done(): boolean;
begin
  for e: end_t do
    if tx[e].taken != msgs(e) | outstanding(e) != 0 | rx[1 - e].delivered != msgs(e) then
      return false;
    end;
  end;
  return true;
end;

startstate "link up"
  for e: end_t do
    tx[e].taken := 0;
    tx[e].last_acked := SEQ_MOD - 1;
    tx[e].newest := SEQ_MOD - 1;
    undefine tx[e].store;
    tx[e].replaying := false;
    undefine tx[e].replay_ptr;
    rx[e].expected := 0;
    rx[e].delivered := 0;
    rx[e].nak_open := false;
    rx[e].nak_due := false;
    chan[e].count := 0;
    undefine chan[e].slot;
  end;
end;

ruleset e: end_t do

  rule "send new payload"
    chan[e].count < CHAN_CAP & !tx[e].replaying &
    tx[e].taken < msgs(e) & outstanding(e) < WINDOW
  ==>
  var f: flit_t;
  begin
    tx[e].newest := seq_inc(tx[e].newest);
    tx[e].store[tx[e].newest % WINDOW] := tx[e].taken;
    f.kind := PAYLOAD;
    f.seq := tx[e].newest;
    f.id := tx[e].taken;
    stamp(e, f);
    push(e, f);
    tx[e].taken := tx[e].taken + 1;
  end;

  rule "send replayed payload"
    chan[e].count < CHAN_CAP & tx[e].replaying
  ==>
  var f: flit_t;
  begin
    assert dist(tx[e].replay_ptr, tx[e].last_acked) >= 1 &
           dist(tx[e].replay_ptr, tx[e].last_acked) <= outstanding(e)
           "replay pointer outside the unacked range";
    f.kind := PAYLOAD;
    f.seq := tx[e].replay_ptr;
    f.id := tx[e].store[tx[e].replay_ptr % WINDOW];
    stamp(e, f);
    push(e, f);
    if tx[e].replay_ptr = tx[e].newest then
      tx[e].replaying := false;
      undefine tx[e].replay_ptr;
    else
      tx[e].replay_ptr := seq_inc(tx[e].replay_ptr);
    end;
  end;

  -- An idle flit stands also for an inserted LL flit during a replay. A second
  -- idle with the header of the idle at the channel tail is left out, because
  -- the receiver treats the pair like one of them.
  rule "send idle"
    chan[e].count < CHAN_CAP & !same_idle_at_tail(e)
  ==>
  var f: flit_t;
  begin
    f.kind := IDLE;
    undefine f.seq;
    undefine f.id;
    stamp(e, f);
    push(e, f);
  end;

  rule "replay timeout"
    outstanding(e) > 0
  ==>
  begin
    tx[e].replaying := true;
    tx[e].replay_ptr := seq_inc(tx[e].last_acked);
  end;

  -- Receiver at end e takes the oldest flit sent by the other end.
  rule "receive good flit"
    chan[1 - e].count > 0
  ==>
  var f: flit_t;
  begin
    f := chan[1 - e].slot[0];
    pop(1 - e);
    take_header(e, f.ack, f.nak);

    if f.kind = PAYLOAD then
      if f.seq = rx[e].expected then
        assert f.id = rx[e].delivered "payload delivered out of order or twice";
        rx[e].delivered := rx[e].delivered + 1;
        rx[e].expected := seq_inc(rx[e].expected);
        rx[e].nak_open := false;
      elsif dist(rx[e].expected, f.seq) >= 1 & dist(rx[e].expected, f.seq) <= WINDOW then
        -- duplicate of a delivered flit
      else
        -- a flit beyond a gap is expected only inside an open error episode
        assert rx[e].nak_open "flit beyond a gap without an open error episode";
        assert dist(f.seq, rx[e].expected) >= 1 & dist(f.seq, rx[e].expected) < WINDOW
               "flit beyond the window";
      end;
    end;
  end;

  -- CRC failure: the whole flit is dropped, header included.
  rule "receive corrupted flit"
    chan[1 - e].count > 0
  ==>
  begin
    pop(1 - e);
    if !rx[e].nak_open then
      rx[e].nak_open := true;
      rx[e].nak_due := true;
    end;
  end;

end;

-- INVARIANTS

invariant "window never exceeded"
  forall e: end_t do outstanding(e) <= WINDOW end;

invariant "unacked flits stored"
  forall e: end_t do
    forall k: 1..WINDOW do
      k > outstanding(e) | !isundefined(tx[e].store[(tx[e].last_acked + k) % WINDOW])
    end
  end;

invariant "delivered never ahead of sent"
  forall e: end_t do rx[1 - e].delivered <= tx[e].taken end;

invariant "receiver never ahead of transmitter"
  forall e: end_t do
    dist(rx[1 - e].expected, tx[e].last_acked) >= 1 &
    dist(rx[1 - e].expected, tx[e].last_acked) <= outstanding(e) + 1
  end;

liveness "every payload delivered and acked" all_done();

cover "full window across sequence wrap"
  outstanding(0) = WINDOW & tx[0].newest < tx[0].last_acked;

cover "ack for a full window across the wrap"
  outstanding(0) = WINDOW & tx[0].newest < tx[0].last_acked &
  chan[1].count > 0 & chan[1].slot[0].ack = tx[0].newest % ACK_MOD;

cover "NAK of the oldest flit at wrap with a full window"
  outstanding(0) = WINDOW & tx[0].newest < tx[0].last_acked &
  chan[1].count > 0 & chan[1].slot[0].nak &
  chan[1].slot[0].ack = tx[0].last_acked % ACK_MOD;

cover "NAK during a replay"
  tx[0].replaying & chan[1].count > 0 & chan[1].slot[0].nak &
  dist(tx[0].replay_ptr, tx[0].last_acked) > 1;
