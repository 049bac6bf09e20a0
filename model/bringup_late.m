const
  WINDOW: 2;               -- replay buffer entries (64 in the design)
  ACK_MOD: 4;              -- 2 * WINDOW values in the header ack field (128)
  SEQ_MOD: 8;              -- sequence space (1024)
  CHAN_CAP: 2;             -- flits in flight per direction
  MSGS_A: 1;               -- payload flits the late adapter sends
  MSGS_B: 3;               -- payload flits the early adapter sends, one more than a window
  MSGS_MAX: 3;
  LATE: 0;                 -- adapter A, up after its peer
  EARLY: 1;                -- adapter B, up from the start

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
    acked: count_t;         -- payload flits freed by acks
    last_acked: seq_t;
    newest: seq_t;
    store: array[0..WINDOW-1] of id_t;
    replaying: boolean;
    replay_ptr: seq_t;
    nak_stalls: 0..2;       -- replays started by a NAK without ack progress since the last progress
  end;

  rx_t: record
    expected: seq_t;
    delivered: count_t;     -- lines taken by the bridges
    nak_open: boolean;      -- error episode open, no further NAK
    nak_due: boolean;       -- next header carries the NAK
    missed: boolean;        -- an early payload flit was refused or failed, nothing delivered since
  end;

var
  up: array[end_t] of boolean;    -- own tx_en high, so link_down low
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
  if e = LATE then return MSGS_A; else return MSGS_B; end;
end;

function outstanding(e: end_t): span_t;
begin
  return dist(tx[e].newest, tx[e].last_acked);
end;

function header_ack(e: end_t): ack_t;
begin
  return ((rx[e].expected + SEQ_MOD - 1) % SEQ_MOD) % ACK_MOD;
end;

-- A flit whose beat 0 reaches the receiver while the own link_down is high
function early(e: end_t): boolean;
begin
  return !up[e];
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

procedure start_replay(e: end_t; from: seq_t);
begin
  tx[e].replaying := true;
  tx[e].replay_ptr := from;
end;

procedure end_replay(e: end_t);
begin
  tx[e].replaying := false;
  undefine tx[e].replay_ptr;
end;

procedure take_header(e: end_t; ack: ack_t; nak: boolean);
var
  offset: span_t;
  acked: seq_t;
  ptr_pos: span_t;
begin
  offset := (ack + ACK_MOD - (tx[e].last_acked % ACK_MOD)) % ACK_MOD;
  acked := (tx[e].last_acked + offset) % SEQ_MOD;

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
  tx[e].acked := tx[e].acked + offset;
  if offset > 0 then
    tx[e].nak_stalls := 0;
  end;

  if nak then
    if acked = tx[e].newest then
      end_replay(e);
    else
      cover e = EARLY & tx[e].acked = 0 & tx[e].nak_stalls = 0 & tx[e].replaying
        "first NAK restarts a timeout replay";
      if offset = 0 then
        assert tx[e].nak_stalls < 2 "second NAK replay without ack progress";
        tx[e].nak_stalls := tx[e].nak_stalls + 1;
      end;
      start_replay(e, seq_inc(acked));
    end;
  elsif tx[e].replaying & offset >= ptr_pos then
    if acked = tx[e].newest then
      end_replay(e);
    else
      tx[e].replay_ptr := seq_inc(acked);
    end;
  end;
end;

-- RECEIVE SIDE

procedure deliver(e: end_t; id: id_t);
begin
  cover e = LATE & rx[e].missed & !rx[e].nak_open "first payload after refused flits, no NAK sent";
  rx[e].expected := seq_inc(rx[e].expected);
  rx[e].nak_open := false;
  rx[e].missed := false;

  -- The bridges drop every line handed to them while link_down is high.
  if !up[e] then
    error "payload lost: delivered while link_down is high";
  end;
  assert id <= rx[e].delivered "payload lost or reordered";
  assert id >= rx[e].delivered "payload delivered twice";
  rx[e].delivered := rx[e].delivered + 1;
end;

procedure open_episode(e: end_t);
begin
  if !rx[e].nak_open then
    rx[e].nak_open := true;
    rx[e].nak_due := true;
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

startstate "B up, A aligning"
  for e: end_t do
    up[e] := e = EARLY;
    tx[e].taken := 0;
    tx[e].acked := 0;
    tx[e].last_acked := SEQ_MOD - 1;
    tx[e].newest := SEQ_MOD - 1;
    undefine tx[e].store;
    tx[e].replaying := false;
    undefine tx[e].replay_ptr;
    tx[e].nak_stalls := 0;
    rx[e].expected := 0;
    rx[e].delivered := 0;
    rx[e].nak_open := false;
    rx[e].nak_due := false;
    rx[e].missed := false;
    chan[e].count := 0;
    undefine chan[e].slot;
  end;
end;

-- A's tx_en rises, and link_down falls with it
rule "A comes up"
  !up[LATE]
==>
begin
  cover outstanding(EARLY) = WINDOW "A comes up with the window of B full";
  up[LATE] := true;
end;

ruleset e: end_t do

  rule "send new payload"
    up[e] & chan[e].count < CHAN_CAP & !tx[e].replaying &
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
    up[e] & chan[e].count < CHAN_CAP & tx[e].replaying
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
      end_replay(e);
    else
      tx[e].replay_ptr := seq_inc(tx[e].replay_ptr);
    end;
  end;

  rule "send idle"
    up[e] & chan[e].count < CHAN_CAP & !same_idle_at_tail(e)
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
    cover e = EARLY & !up[LATE] "timeout replay before A is up";
    start_replay(e, seq_inc(tx[e].last_acked));
  end;

  rule "receive good flit"
    chan[1 - e].count > 0
  ==>
  var f: flit_t;
  begin
    f := chan[1 - e].slot[0];
    pop(1 - e);

    if early(e) then
      -- Refused: the header counts, the payload does not. The peer has
      -- received nothing of this link yet.
      assert f.ack = tx[e].last_acked % ACK_MOD & !f.nak "early flit carries an ack or a NAK";
      take_header(e, f.ack, f.nak);
      if f.kind = PAYLOAD then
        cover true "early payload flit refused";
        rx[e].missed := true;
      end;
    else
      take_header(e, f.ack, f.nak);
      if f.kind = PAYLOAD then
        if f.seq = rx[e].expected then
          deliver(e, f.id);
        elsif dist(rx[e].expected, f.seq) >= 1 & dist(rx[e].expected, f.seq) <= WINDOW then
          -- duplicate of a delivered flit
        else
          -- The first gap after refused early flits comes without an open episode.
          assert rx[e].nak_open | rx[e].missed "flit beyond a gap without an open error episode";
          assert dist(f.seq, rx[e].expected) >= 1 & dist(f.seq, rx[e].expected) < WINDOW
                 "flit beyond the window";
          cover !rx[e].nak_open "gap after refused early flits";
          open_episode(e);
        end;
      end;
    end;
  end;

  -- CRC failure: the whole flit is dropped, header included. A lost flit
  -- fails its CRC in its slot.
  rule "receive corrupted flit"
    chan[1 - e].count > 0
  ==>
  begin
    if early(e) & chan[1 - e].slot[0].kind = PAYLOAD then
      rx[e].missed := true;
    end;
    pop(1 - e);
    if !early(e) then
      open_episode(e);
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

invariant "no payload lost after its ack"
  forall e: end_t do tx[e].acked <= rx[1 - e].delivered end;

invariant "receiver never ahead of transmitter"
  forall e: end_t do
    dist(rx[1 - e].expected, tx[e].last_acked) >= 1 &
    dist(rx[1 - e].expected, tx[e].last_acked) <= outstanding(e) + 1
  end;

liveness "every payload delivered and acked" all_done();
