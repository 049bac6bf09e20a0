const
  REPLAY_FLITS: 3;          -- stored flits to resend
  STREAK_LIMIT: 1;          -- inserted LL flits allowed ahead of one stored flit

type
  stored_t: enum { LL_FREE, BULK_HEAD };   -- BULK_HEAD: bulk in words 1 to 15

var
  left: 0..REPLAY_FLITS;              -- stored flits still to resend
  head: stored_t;                     -- next stored flit
  reserved: boolean;                  -- next slot belongs to the head flit
  ll_held: boolean;                   -- message in the holding register
  streak: 0..STREAK_LIMIT + 1;        -- inserted flits since the last stored flit
  restarts: 0..1;

function ll_ready(): boolean;
begin
  return !ll_held & !reserved;
end;

ruleset first: stored_t do
  startstate "replay starts"
    left := REPLAY_FLITS;
    head := first;
    reserved := false;
    ll_held := false;
    streak := 0;
    restarts := 1;
  end;
end;

-- LL INPUT
-- A message is taken only when the next beat 0 can carry it.

rule "LL message accepted"
  ll_ready()
==>
begin
  ll_held := true;
end;

-- ONE FLIT SLOT

rule "slot: stored flit"
  left > 0 & !isundefined(head) & (head = LL_FREE | !ll_held | reserved)
==>
begin
  if ll_held then
    if head = LL_FREE then
      ll_held := false;
    else
      error "accepted LL message missed its slot";
    end;
  end;
  left := left - 1;
  streak := 0;
  reserved := false;
  undefine head;
end;

rule "slot: inserted LL flit ahead of a stored flit"
  left > 0 & !isundefined(head) & head = BULK_HEAD & ll_held & !reserved
==>
begin
  ll_held := false;
  streak := streak + 1;
  assert streak <= STREAK_LIMIT "replay stopped by LL traffic";
  reserved := true;
end;

rule "slot: replay over"
  left = 0
==>
begin
  ll_held := false;
  reserved := false;
end;

-- the next stored flit's words 1 to 15 are either kind
ruleset kind: stored_t do
  rule "next stored flit"
    left > 0 & isundefined(head)
  ==>
  begin
    head := kind;
  end;
end;

-- a NAK restarts the replay from an earlier flit
ruleset kind: stored_t do
  rule "replay restarted by a NAK"
    restarts > 0 & left > 0 & !isundefined(head)
  ==>
  begin
    restarts := restarts - 1;
    left := REPLAY_FLITS;
    head := kind;
  end;
end;

invariant "held LL message has a slot"
  !ll_held | left = 0 | isundefined(head) | head = LL_FREE | !reserved;

liveness "replay finishes" left = 0;

cover "inserted LL flit then stored flit"
  reserved & left > 0 & !isundefined(head) & head = BULK_HEAD;
