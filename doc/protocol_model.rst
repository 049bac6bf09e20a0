Protocol models
===============

The link-layer rules for acks, NAKs, go-back-N replay, the replay timer, the
mode-switch countdown and the refusal of flits that arrive before the own link is
up are model-checked with rumur, a Murphi model checker. Six small models sit in
``model/``. Each runs at the smallest size at which
the interesting requests collide, and each is checked for safety (assertions and
invariants), for progress (a rumur ``liveness`` property) and for coverage
(rumur ``cover`` properties, where a cover that is never hit counts as an error).

``make model`` runs ``model/run.sh``. The script translates each model with
rumur, compiles the verifier with ``cc -O2 -mcx16`` and runs it in
``build/model/``. It then checks a set of edited copies of the models, each
with one rule broken, and expects every copy to fail with its own message. The
script fails when rumur or the compiler is missing, when a verifier reports an
error or a deadlock, when a broken copy is not caught, and when a run exceeds
300 seconds (``MODEL_TIME_LIMIT``). Verifiers use two threads
(``MODEL_THREADS``). ``model/run.sh NAME ...`` runs single checks by name.
The first three models and their broken copies take 10 to 12 minutes, most of
it in the liveness search of the broken copies, and the two newer models with
theirs add three to six minutes on a loaded machine. The late bring-up model
and its copies add about a minute, so the target stays outside CI.

Sizes
-----

The models keep the structure of the design and shrink its numbers. The window
is ``W`` flits, the ack field resolves ``2W`` values and the sequence space is
larger than the ack field, as in the design. The table gives the sizes of the
first two models. The pipeline model, the two-direction switch model and the
late bring-up model give theirs in their own sections.

.. list-table::
   :header-rows: 1

   * - parameter
     - design
     - model
   * - replay window ``W``
     - 64 flits
     - 2 flits
   * - ack field
     - 7 bits (128 values)
     - 2 bits (4 values)
   * - sequence space
     - 1024
     - 8
   * - flits in flight per direction
     - about a round trip
     - 2 (retry model), 3 (mode-switch model)
   * - payload flits sent
     - unbounded
     - 9 from A and 1 from B (retry), 4 (mode switch)
   * - control flits per switch
     - 4
     - 4
   * - slots from the first control flit to the switch
     - 24
     - 6
   * - replays without progress before a retrain
     - register
     - 2

Nine payload flits from A take the sequence once around with a full window of
two, so the model reaches every window position across the wrap.

Retry link model
----------------

``model/retry_link.m`` has two ends, A and B. Each end has a transmitter and a
receiver, and each direction is an in-order channel.

- The transmitter keeps ``last_acked``, ``newest_sent``, the replay buffer
  indexed by sequence modulo ``W``, a replay flag and a replay pointer. It sends
  a new payload flit when no replay runs and fewer than ``W`` flits are unacked,
  a replayed flit while a replay runs, or an idle flit at any time. An idle flit
  also stands for an LL flit inserted during a replay.
- Every header, idle or payload, carries the receiver's cumulative ack (low bits
  of ``expected - 1``) and the NAK bit when a NAK is due.
- A flit can arrive good or corrupted. A corrupted flit is dropped whole, header
  included, and opens an error episode when none is open. The NAK goes out in
  the next header sent in the other direction, once per episode. The episode
  closes when the expected flit arrives.
- A good header is expanded with the rule of ``kd_pkg::ack_expand`` and checked
  against ``(a - last_acked) mod S <= (newest_sent - last_acked) mod S``. A
  NAK replays from the flit after its ack, also during a replay. The replay
  timer is an event that can fire whenever unacked flits exist and restarts the
  replay from the oldest unacked flit. Its condition that no ack advanced adds
  nothing in a model without time, because the timer restarted by the last ack
  can still expire.

The model checks the following.

- Every payload flit is delivered once and in order (each flit carries the
  index of its payload, and the receiver asserts that it is the next one).
- The ack check never fails. A NAK naming ``last_acked`` and a full-window ack
  across the wrap are both accepted.
- The window is never exceeded and every unacked entry holds its flit. Freed
  entries are undefined in the model, so reading one is an error.
- The receiver's expected sequence never runs ahead of ``newest_sent + 1`` or
  behind ``last_acked + 1``.
- A payload flit that is neither expected nor a duplicate arrives only while an
  error episode is open, and lies less than ``W`` flits ahead.
- Liveness: from every reachable state, a state in which both ends have sent,
  delivered and acked everything can still be reached. Deadlock detection is
  on as well. The invariant that unacked flits let a timeout or replay fire
  holds by the timer's enabling condition, so the liveness property is the
  check that counts.
- Covers: a full window across the sequence wrap, the ack for a full window
  across the wrap, a NAK of the oldest flit at the wrap with a full window, and
  a NAK arriving during a replay.

Two idle flits in a row with the same header are sent as one. A receiver gets
the same result from the pair as from one of them, good or corrupted, and the
rule keeps the state count in bounds.

Mode-switch model
-----------------

``model/mode_switch.m`` covers the direction from A to B with two modes, one
with the larger and one with the smaller slot space. B only returns headers. A
runs the same replay logic as in the retry model, and each stored flit records
the slot space it was packed for.

- The sideband agreement can happen at any point of the traffic. From then on A
  packs new flits for the smaller of the two spaces.
- A starts the countdown only when no unacked flit is packed for more space than
  the new mode. It sends four control flits, each naming the slots left until
  the first new-mode flit, with payload, replayed or idle flits between them as
  long as the remaining control flits still fit.
- B counts every arriving flit as one slot, good or corrupted. On its first good
  control flit it starts its own count, and later good control flits must agree
  with it. A flit that arrives in a mode other than B's fails its CRC.
- A retrain drops every flit in flight and keeps the sequence numbers, the
  replay buffer and B's receive state. It replays from the oldest unacked flit.
  It happens after two replays without ack progress, and once more at any time
  for another cause (lost alignment). A retrain between the agreement and A's
  last old-mode slot brings the link up in the larger of the two modes, and the
  switch runs again when that is the old mode. A retrain after that comes up in
  the new mode.

The model checks that a flit packed for the larger space is never sent in the
smaller mode, that after a good control flit both ends change mode at the same
flit, that control flits agree on the switch slot, and that every run can still
deliver all payload and finish the switch (liveness). Covers: the switch ends
with a replay still running, a retrain during the drain with a large flit
stored, and all four control flits lost.

Replay with LL traffic model
----------------------------

``model/replay_ll.m`` works on whole flit slots during a replay. Each stored flit
either had LL in words 1 to 15 (those words can take a fresh LL message) or bulk
there (they are resent as stored). LL messages may arrive whenever the input is
ready, and a NAK may restart the replay once from a flit of either kind.

- When the next stored flit has bulk in words 1 to 15 and an LL message is held,
  one unsequenced LL flit is inserted, and the next slot is reserved for the
  stored flit.
- LL ready is low while a message is held and while the next slot is reserved.

The model checks that a held LL message always gets the next slot, that no
stored flit waits behind more than one inserted flit, and that the replay
finishes (liveness). Under an LL message in every slot a replay of flits with
bulk in words 1 to 15 runs at one stored flit per two slots.

The same model follows the first five messages placed to the receiver with
their message numbers.

- A message takes the transmit counter when it is placed: in a stored flit
  whose words 1 to 15 take a fresh message, in an inserted flit, or in a new
  flit after the replay. The counter starts two below the wrap, so the numbers
  wrap.
- The lanes deliver the flit once, or twice after a slip by a whole flit slot,
  and each read passes or fails on its own. A lost or cut flit is a failing
  read. A slot waits until the lanes have delivered the previous flit with a
  message, which stands for a decoder that keeps up.
- Reads take decoder slots in ring order, and a slot is taken again only after
  its verdict, so a read can be overtaken by at most two later reads. Verdicts
  come one at a time in any order, and each applies the window rule of
  ``interface.rst`` to the state left by the one before.
- One link-up may come once the decoder is empty. It clears the counter and
  the window.

It checks that no message is delivered twice, that a passing read is taken for
a repeat only when its message has been delivered, and that the highest
delivered number is always marked. Covers: a repeat aborted, a message joined
after a later one, a window restart, and every message delivered with a fresh
message in a replayed flit.

The sizes are a number space of 8 (16 bits in the design), a window of 4
(32) and 3 decoder slots (16). As in the design, the window is larger than the
distance by which a verdict can be overtaken, and the number space leaves room
for the window and the longest run of lost messages.

Retry pipeline model
--------------------

``model/retry_pipe.m`` follows the transmit side of A cycle by cycle at x16, as
``kd_retry`` and ``kd_flit_packer`` register it. Every clock step is one rule
that updates all registers together.

- The retry controller has its header registers (ack, NAK, valid), which the
  controller acts on one cycle after a header arrives, ``newest``,
  ``last_acked``, the replay flag and pointer, the timer and the replay count.
  The replay buffer has ``W`` entries of four beats. Each beat holds the
  sequence number of the flit that wrote it.
- The packer decides a flit at the start of every slot from the registered
  replay flag, pointer, hold and next sequence number. It reads beat ``b`` of a
  replayed flit in cycle ``b`` of the slot, and passes every beat through the
  assembly and output stages. Beats of a new payload flit are written to the
  buffer from the output stage, two cycles after they are planned.
- The stalls and bypasses are those of the specification only: one flit per
  slot, new flits held during a replay and with a full window, and an LL flit
  inserted ahead of a stored flit, after which the next slot is reserved for
  the stored flit. A replay slot can go to such an inserted flit at any slot
  that is not reserved. A slot without a replay can carry an idle flit instead
  of a new one.
- A request to switch to less slot space can come in any cycle. From then on
  new flits are packed for the smaller space, and the transmitter waits until
  the newest flit packed for the larger space is acked, as ``kd_pack_slot``
  tracks it in ``sw_seq_r``. The countdown and the switch itself are one step
  in the model, taken right after the wait, so any stored flit packed for the
  larger space that is replayed later is sent in the smaller mode. A retrain
  during the wait drops the request, and a new request can follow.
- A retrain is an ``abort`` cycle. It cuts the flits in the pipeline, still
  stores a cut payload flit whole, and lowers ``tx_en`` until the pipeline has
  drained. It follows a retrain request at any later cycle, and one retrain for
  another cause can happen at any time.
- B and the two channels are not cycle models. Payload flits and B's headers
  travel in order with any delay and can be lost, and B can also fail an idle
  or inserted flit from A at any time. A cycle in which a payload flit would
  enter a full channel waits, which stands for a channel that delivers sooner.

The model checks the following.

- Ownership: a replay decision names an unacked flit, a store never overwrites
  a beat of an unacked flit, and the replay pointer always names an unacked
  flit.
- Data: every beat read for a replay holds that flit, and no read meets a
  store on one buffer address in one cycle. An entry whose flit is acked is
  undefined from then on unless the current slot is still reading it, so a read
  of a freed beat fails.
- Mode: no flit packed for the larger space is replayed after the switch.
- Order: B delivers in sequence, sees a flit beyond a gap only inside an open
  error episode and less than ``W`` ahead, and never runs ahead of A. Without
  CRC escapes no ack is outside the valid range.
- Deadlock and progress: deadlock detection is on, and from every state all
  payload flits can still be delivered and acked (liveness).
- Covers: a replay of the newest flit in the slot right after its own, so its
  last beats are stored while the replay reads the first ones; an ack that
  frees the entry being read; a timeout in the cycle of a replay decision; a
  switch request in the decision cycle of a new flit; and a full window across
  the sequence wrap.

The sizes are a window of 2, an ack field of 4 values, a sequence space of 8,
two payload flits, two flits and two headers in flight, a timeout of 3 cycles
and a replay limit of 2. The sequence wraps from 7 to 0 at the first flit after
link-up, so two flits give a full window across the wrap.

Retrain during a switch in both directions
------------------------------------------

``model/mode_retrain.m`` has both adapters, each with a transmitter (replay,
drain and countdown) and a receiver. Acks ride the headers of the flits going
the other way, so a flit decoded in the wrong mode loses its ack as well.

- The sideband agreement is staggered as in ``kd_train_switch``. The adapter
  that accepts the request agrees first, and the requester agrees when the
  acknowledge arrives, or learns the switch from the retrain exchange.
- Each adapter reports its switch unfinished from its agreement until its
  transmitter has sent the last old-mode slot and its receiver runs in the new
  mode.
- A retrain can start at any time and follows the rule of ``link.rst``. While
  either adapter reports an unfinished switch, both directions come up in the
  mode with the larger slot space. When that is the old mode both transmitters
  rerun the switch, and until the rerun request reaches the packer a
  transmitter still packs new flits for the full old space. Otherwise the
  switch counts as done in both directions. With no switch unfinished the link
  comes up in the mode that the leader last agreed.

The model checks that no flit packed for the larger space is sent in the
smaller mode, that both ends of a direction change mode at the same flit after
a good control flit, that control flits agree on the switch slot, that each
direction delivers in order, and that from every state all payload can still be
delivered and both adapters can finish the switch (liveness). Covers: a
direction that has switched while the other still drains a large flit, an
acceptor that has finished its countdown before the requester agreed, and a
rerun after a retrain.

To keep the state count in bounds the model is smaller than the one-direction
model: a window of 1, one payload flit each way, two flits in flight each way,
two control flits with the switch two slots after the first, idle flits only
into an empty channel, and a replay timer that fires only when nothing is in
flight. The ack carries the whole sequence number. The replay limit is
replaced by a retrain that can start at any time. The countdown at full length,
four control flits over 24 slots scaled to 6, stays with ``mode_switch.m``.

Late bring-up model
-------------------

``model/bringup_late.m`` starts at the ``init`` of a bring-up in which adapter
B raises ``tx_en`` before adapter A, as it does when B's READY is lost. Both
ends have the transmitter and receiver of the retry model, with these
differences.

- B is up from the start. A stays down (its ``link_down`` is high) until one
  event, A coming up, which can happen at any point. Before it A sends nothing,
  so B receives nothing from A.
- A flit that reaches A's receiver while A is down is early. An early flit is
  not delivered, does not advance the expected sequence number and opens no
  error episode, whether its CRC passes or fails. The header of an early flit
  that passes its CRC goes to A's transmitter like any other.
- Once A is up its receiver follows the usual rules. It still expects sequence
  0, so the first payload flit it sees beyond a refused one is a gap, which
  opens an episode and sends a NAK that acks nothing. B's replay timer can fire
  at any point while flits are unacked, also before A is up.
- A's bridges drop every line that the receive link layer hands them while
  ``link_down`` is high. The model keeps this fact of the design, so a line
  handed over while A is down is reported as lost.

The model checks the following.

- Every payload flit that B took is delivered at A's ports exactly once and in
  order, and nothing is delivered at A while A is down. The same holds from A
  to B.
- No ack frees a flit that the peer's ports have not taken.
- Every early header acks nothing and carries no NAK, and no ack is ever
  outside the valid range.
- A flit beyond a gap arrives only inside an open error episode or, once A is
  up, while A has missed an early payload flit and delivered nothing since. It
  lies less than ``W`` ahead.
- A transmitter starts at most one replay on a NAK without ack progress between
  two acks that make progress. Its timeouts have no bound in a model without
  time (see the findings).
- The window, the stored flits and the receiver's position hold as in the retry
  model. Deadlock detection is on, and from every state all payload flits can
  still be delivered and acked (liveness).
- Covers: an early payload flit refused, a timeout replay of B before A is up,
  A coming up with B's window full, a gap after refused flits, A's first NAK
  restarting a timeout replay of B, and A's first delivery after refused flits
  with no NAK sent, which only B's timer brings about.

The sizes are those of the retry model (a window of 2, an ack field of 4
values, a sequence space of 8 and two flits in flight each way), with three
payload flits from B, one more than a window, and one from A. The sequence
starts at 0 and does not wrap, because ``init`` clears it at both ends and the
retry model covers the wrap.

The writer had to decide the following.

- A flit is early by A's state when it arrives, and its arrival and its
  decision are one step. The design fixes the class at raw beat 0 and decides
  flits in arrival order, so an early flit decided after the link-up is still
  refused and the flits behind it are not, which the single step gives as well.
- The "no ack" of A's first headers is the ack of sequence 1023 (7 in the
  model), which B expands to its own ``last_acked``. A separate no-ack code
  would act the same way at B.
- A lost flit is a flit that fails its CRC in its slot, as in the retry model.
  While A is down both are refused alike.
- The model starts at A's ``init``. That comes before B's first flit, because B
  waits for A's READY, which A sends after ``init``.
- Only A is late. The case with B late is the same model with the ends swapped.
- The early headers are not assumed to be empty. The model asserts it for every
  early header that passes its CRC.

Results
-------

Rumur 2025.02.02 and gcc 12.4, two threads, run by ``make model``. State counts
of the broken copies vary between runs because the search is parallel, and run
times depend on the load of the machine. A full run of the first three models
took 10 to 12 minutes. The figures of ``retry_pipe`` and ``mode_retrain`` were
taken on an 8-core machine at load averages of 27 to 39. There ``retry_link``
took 211 to 407 s and ``mode_switch`` 127 to 334 s with the same state counts
as above, so ``make model`` can fail on the 300-second limit at such a load.
A whole run with ``MODEL_TIME_LIMIT=1200`` passed all 22 checks in about an
hour at a load average of 30 to 40. The message numbers of ``replay_ll`` and
its three new copies came later. They ran alone, with the two older copies of
that model, through ``model/run.sh`` and their names, at a load average of
about 30. The late bring-up model and its two copies ran through
``model/run.sh`` and their names at a load average of 4 to 5, where
``bringup_late`` fired 11,990,825 rules. A whole run of ``make model`` with
them passed all 25 checks in about 17 minutes at a load average of 3 to 9.

.. list-table::
   :header-rows: 1

   * - check
     - result
     - states
     - time
   * - ``retry_link``
     - no error, liveness and covers hold
     - 3,076,118
     - 104 to 107 s
   * - ``mode_switch``
     - no error, liveness and covers hold
     - 7,259,186
     - 79 to 104 s
   * - ``replay_ll``
     - no error, liveness and covers hold
     - 348,991
     - 15 s
   * - ``retry_pipe``
     - no error, liveness and covers hold
     - 1,256,068
     - 86 to 189 s
   * - ``mode_retrain``
     - no error, liveness and covers hold
     - 1,390,432
     - 53 to 140 s
   * - ``bringup_late``
     - no error, liveness and covers hold
     - 1,846,055
     - 51 to 59 s

Each broken copy is the model edited by one ``sed`` expression in
``model/run.sh``. All are caught.

.. list-table::
   :header-rows: 1

   * - copy
     - edit
     - caught by
     - states
   * - ``retry_link_stale_pointer``
     - an ack leaves the replay pointer alone
     - replay pointer outside the unacked range
     - 387 to 2,723
   * - ``retry_link_ack_field_w``
     - ack field resolves ``W`` values
     - liveness
     - 2,873,604
   * - ``retry_link_valid_w``
     - acks ``W`` or more ahead are discarded
     - liveness
     - 3,083,988
   * - ``retry_link_no_timeout``
     - no replay timer
     - liveness
     - 735,715
   * - ``mode_switch_retrain_new_mode``
     - retrain comes up in the new mode
     - flit packed for the larger space sent in the smaller mode
     - 214
   * - ``mode_switch_no_drain``
     - countdown starts with large flits unacked
     - flit packed for the larger space sent in the smaller mode
     - about 1,150,000
   * - ``mode_switch_count_good_only``
     - receiver counts only good flits
     - control flits disagree on the switch slot
     - about 5,000
   * - ``mode_switch_no_replay_limit``
     - no retrain after replays without progress
     - liveness
     - 6,717,105
   * - ``replay_ll_ready_ignores_slot``
     - LL ready ignores the reserved slot
     - held LL message has a slot
     - 65
   * - ``replay_ll_no_reservation``
     - no slot reserved after an inserted flit
     - replay stopped by LL traffic
     - 72
   * - ``replay_ll_window_short``
     - a window of 2, shorter than the overtaking distance of a verdict
     - message delivered twice
     - 13,985
   * - ``replay_ll_numbers_small``
     - a number space of 4, no larger than the window
     - fresh message taken for a repeat
     - 62,286
   * - ``replay_ll_far_behind_repeat``
     - a number up to half the space behind the highest is a repeat, as first proposed
     - fresh message taken for a repeat
     - 121,414
   * - ``retry_pipe_stale_pointer``
     - an ack leaves the replay pointer alone
     - replay pointer names an unacked flit
     - 504 to 2,673
   * - ``retry_pipe_abort_ignores_ack``
     - a retrain resumes after the old ``last_acked``
     - replay pointer names an unacked flit
     - 511 to 1,749
   * - ``retry_pipe_free_on_ack``
     - an entry is freed at its ack while a slot still reads it
     - replay reads a freed or unwritten beat
     - 933 to 6,203
   * - ``retry_pipe_drain_misses_request_cycle``
     - the drain ignores a flit decided in the cycle of the switch request, as
       ``kd_flit_packer`` does today
     - flit packed for the larger space sent in the smaller mode
     - 1,046 to 1,555
   * - ``mode_retrain_leader_bit``
     - the retrain mode follows the leader's state only
     - flit packed for the larger space sent in the smaller mode
     - 14,789 to 24,033
   * - ``mode_retrain_tx_bit``
     - an adapter reports only its transmitter's progress
     - flit packed for the larger space sent in the smaller mode
     - 4,222 to 9,535
   * - ``bringup_late_early_delivery``
     - A's receiver takes flits while A is down, as it does today
     - payload lost: delivered while link_down is high
     - 11
   * - ``bringup_late_gap_in_episode``
     - a flit beyond a gap is allowed only inside an episode, as
       ``interface.rst`` states
     - flit beyond a gap without an open error episode
     - 322 to 453

Rules the models fix
--------------------

The models pass with the following rules, which the retry controller, the
receive unpacker and the link trainer must follow.

- At link-up ``last_acked`` and ``newest_sent`` are 1023, and the receiver
  expects sequence 0, so its first headers ack 1023. That ack is valid.
- A header takes the cumulative ack and any due NAK when it is built. The NAK
  bit goes out in exactly one header. Replayed, inserted and control flits carry
  fresh headers.
- Any flit that fails its CRC opens an error episode, because its type is
  unknown. With nothing outstanding the NAK names ``newest_sent`` and no replay
  starts. A NAK naming ``newest_sent`` also ends a running replay.
- An ack that reaches or passes the replay pointer moves the pointer to the
  flit after the ack. The replay ends when the ack covers ``newest_sent``.
- A NAK during a replay restarts it from the flit after its ack. A timeout,
  also during a replay, restarts it from the oldest unacked flit.
- At the receiver a flit with ``(expected - seq) mod 1024`` in 1 to 64 is a
  duplicate. Any other unexpected flit arrives only while an error episode is
  open, with ``(seq - expected) mod 1024`` in 1 to 63. Both hold as assertions
  in the model and can be asserted in the RTL. In the same way the ack check
  never fails without a CRC escape, so the discard counter counts escapes only.
- Every flit slot counts down at the receiver, whether the flit passes its CRC
  or not. A control flit with slots left ``n`` means ``n - 1`` more flits in the
  old mode, and later control flits must give the same switch slot.
- An adapter's switch is unfinished from its own agreement until its
  transmitter has sent the last old-mode slot and its receiver runs in the new
  mode. While either adapter reports an unfinished switch, a retrain brings both
  directions up in the mode with the larger slot space and both run the switch
  again if that is the old mode. Otherwise the link comes up in the mode last
  agreed. The receiver half of the bit is needed, not only cautious: the
  acceptor of a switch can finish its countdown before the requester has heard
  the acknowledge, and the requester may then still store flits packed for the
  larger space. ``mode_retrain.m`` checks this rule in both directions.
- A replay slot keeps reading its entry for four cycles after the decision,
  also when an ack frees the entry in between. This is safe because new flits
  wait until the replay has ended, so the next store to that entry comes at
  least three cycles after the last read. The replay of the newest flit can
  start in the slot after its own, and its beats are read two cycles after they
  are stored.
- A retrain in the cycle in which an ack takes effect resumes from the flit
  after that ack. ``kd_retry`` does this.
- The drain before a switch to less slot space covers every stored flit packed
  for the larger space, including a flit decided in the cycle in which the
  switch request arrives.
- The replay limit counts timeouts as well as NAK replays. After a lost NAK or
  the loss of all four control flits only timeouts fire.
- During a replay, a stored flit with bulk in words 1 to 15 follows at most one
  inserted LL flit, and LL ready is low while its slot is reserved.
- A repeat is told by its message number alone. The window of delivered
  numbers must be larger than the distance by which a verdict can be
  overtaken, and a number outside it is new.
- A receiver refuses every flit whose raw beat 0 arrives while its own
  ``link_down`` is high. The flit is decided in its turn but not delivered,
  does not advance the expected number and opens no error episode, whether its
  CRC passes or fails. The ack and credit of a header that passes its CRC go to
  the own transmitter.
- After such a refusal the first gap following the link-up comes without an
  open episode. It opens one and sends the NAK. The statement that a flit
  beyond a gap arrives only inside an episode therefore holds from the first
  delivery after the link-up. When the peer's window is full and no payload
  flit follows, no gap is seen and only the peer's replay timer recovers.

Findings
--------

.. list-table::
   :header-rows: 1

   * - failing case
     - decision
   * - A times out and starts a replay at flit 0. B's ack for flit 0 arrives
       before the replayed flit leaves. The replay then reads a freed entry, and
       its pointer lies outside the unacked range (counterexample of 7 steps).
     - An ack that passes the replay pointer moves it to the flit after the ack
       or ends the replay.
   * - With the ack field resolving only ``W`` values, the ack for a full window
       aliases to ``last_acked``. A never frees the window and replays forever
       while B drops the duplicates.
     - The ack field resolves ``2W`` values (7 bits for 64), as decided.
   * - With acks valid only up to ``W - 1`` ahead, the cumulative ack after a
       full window is discarded every time. The link livelocks on timeouts.
     - The validity rule spans ``W + 1`` values, as decided.
   * - A corrupted payload flit opens an episode, and the flit carrying the NAK
       is corrupted on the way back. No second NAK follows.
     - The replay timer is required for progress. The once-per-episode rule
       stays.
   * - After the agreement to a smaller slot space, with a flit packed for the
       larger space unacked, a retrain brings the link up in the new mode, and
       the replay sends that flit in the smaller mode (4 steps).
     - A retrain during a switch comes up in the larger mode and reruns the
       switch.
   * - If the countdown starts while a large flit is unacked, a retrain after
       the switch replays it in the smaller mode.
     - The drain before the first control flit stays.
   * - A receiver that counts only good flits loses a slot for every corrupted
       flit between control flits, and its count disagrees with the next control
       flit (7 steps).
     - Every slot counts, good or not.
   * - All four control flits are lost. B stays in the old mode and every
       new-mode flit fails. Without a retrain on replays without progress the
       link never recovers.
     - The replay limit leads to a retrain, which comes up in the new mode.
   * - LL ready stays high in the slot after an inserted flit. The message taken
       then must wait behind the reserved stored flit, two slots in all.
     - LL ready is low while the next slot is reserved.
   * - Without a reserved slot, an LL message in every slot inserts an LL flit
       in every slot, and the stored flit never leaves.
     - At most one inserted flit ahead of each stored flit.
   * - Messages 0, 1 and 2 take three decoder slots, and 1 fails. Message 2 is
       joined first and becomes the highest. Message 0 is joined next and,
       with a window of 2, lies outside it, so it restarts the window at 0.
       The second read of message 2 after a slip is then new again and is
       delivered twice.
     - The window covers more than the overtaking distance of a verdict (32
       numbers against 16 decoder slots). A new number outside the window
       restarts it, which is safe only under that bound.
   * - After message 0 is delivered, messages 1 to 3 are lost, and message 4
       lies half the number space ahead. A rule that counts such a number as
       behind the highest aborts it as a repeat although it was never
       delivered.
     - A number outside the window is new, whichever side of the highest it
       lies on.
   * - The retry pipeline at the RTL's timing shows no fault. A replay is
       decided for flit 0 in the cycle in which the ack for flit 0 takes
       effect, and the slot reads beats 1 to 3 of the freed entry. If a freed
       entry could be written at once, those reads would return another flit
       (broken copy, 13 to 17 steps). The replay of the newest flit reads
       beats two cycles after they are stored (cover).
     - The replay slot keeps its entry until its last beat is read. New flits
       wait for the end of the replay, which gives this.
   * - With nothing unacked, the switch request to less slot space comes in
       the cycle in which the packer decides a new flit packed for the larger
       space (flit 0). ``kd_pack_slot`` sets ``sw_seq_r`` to
       ``i_next_seq - 1``, which is the flit before it, so the wait ends at
       once. A corrupted idle flit then brings a NAK, and flit 0 is replayed
       after the switch in the smaller mode (7 steps, five of them clock
       cycles).
     - The drain must cover a flit decided in the cycle of the request.
       ``kd_pack_slot`` now takes ``i_next_seq`` itself when a new flit is
       decided in the request cycle. The model follows the specification, and
       the copy named ``retry_pipe_drain_misses_request_cycle`` keeps the old
       capture. A
       probe in a copy of the transmit link testbench, with the request in the
       decision cycle of flit 22 (packed to word 62) and that flit and its NAK
       lost, saw the first control flit leave with flit 22 unacked and
       ``a_replay_fits_mode`` fire on its replay after the switch.
   * - A retrain in the cycle in which an ack takes effect, if it resumed from
       the old ``last_acked``, would point the replay at an acked flit and
       replay with nothing unacked.
     - The retrain resumes after the ack of the same cycle, as ``kd_retry``
       does.
   * - A accepts B's switch to less slot space and finishes its countdown
       before B hears the acknowledge. B still stores a flit packed for the
       larger space. If each adapter reported only its transmitter's progress,
       neither would report an unfinished switch, a retrain would come up in
       the new mode and B would replay that flit in it (7 steps).
     - The receiver half of the switch-unfinished bit stays. A was still
       receiving in the old mode, so it reports the switch unfinished.
   * - B accepts the leader's switch to more slot space, finishes its countdown
       and sends a flit packed for the new space. If the retrain used the
       leader's state alone, the leader (not yet agreed) would bring the link
       up in the old mode and B would replay that flit in it (8 steps).
     - The pair of modes comes from whichever adapter reports an unfinished
       switch.
   * - A's receiver takes B's flit 0 as it does today, although A is still
       down. A's bridges drop the line, and A's first header acks the flit, so
       B frees it. The broken copy ``bringup_late_early_delivery`` is caught at
       the hand-over (2 steps). Two probe copies in which the bridges drop the
       line without a report were caught by the delivery order check (B sends
       0 and 1, A takes 0, A comes up and takes 1, 5 steps) and, with that
       check also taken out, by the check that no ack frees an undelivered
       flit (A sends a header with ack 0 after coming up, 5 steps).
     - A receiver refuses every flit that arrives while its own ``link_down``
       is high, and keeps the header's ack and credit (and its control word,
       which the model leaves out). ``bringup_ready_lost`` failed on this
       case before ``kd_rx_order`` followed the rule, and passes now.
   * - B sends 0 and 1, A refuses 0 and comes up, and 1 arrives. It is a gap
       with no episode open, which the rule of ``interface.rst`` for flits
       beyond a gap does not allow (5 steps, copy
       ``bringup_late_gap_in_episode``).
     - The gap opens an episode and sends a NAK that acks nothing, so B
       replays from flit 0. The rule of ``interface.rst`` holds only from the
       first delivery after the link-up, and an assertion of it in the receive
       unit needs the same exception.
   * - A comes up with B's window full and no payload flit of B in flight. A
       sees no gap and sends no NAK (cover).
     - Only B's replay timer resends flit 0, which the liveness check
       confirms. Payload from B waits for B's next timeout.
   * - Found by reasoning from the timer and sideband figures, outside the
       model. While A is down B's timer starts a replay without ack progress
       every ``REPLAY_TIMEOUT`` cycles, and A's NAK adds one more. With the
       reset values (384 cycles and a limit of 8) a late start of about 2,700
       cycles, counted from B's first flit to A's NAK at B, reaches the replay
       limit, and B asks for a retrain while A is still aligning. One lost
       READY makes the start about 430 cycles late in ``bringup_ready_lost``,
       and each further loss adds a resend period of 513 cycles, so six lost
       READYs in a row reach the limit.
     - None in the models. The model has no time and no retrain, so it cannot
       show the count. The rule for early flits does not change it, because A
       sends no ack before its ``tx_en`` rises in the design of today as well.
       What a retrain of B does to A in the align state is not modeled.

The liveness counterexamples printed by rumur run to 25 to 35 steps and are not
the shortest. The failing cases above give their core, which the directed tests
below reproduce.

Directed tests
--------------

Each finding becomes a directed test of the retry, receive and training logic.
Faults are injected by the lane model. The table gives each case as the
top-level test must run it. The tests carry these names, except
``retry_nak_oldest_wrap``, which runs as ``dr7_nak_wrap``.
``bringup_late_gap`` and ``bringup_late_full_window`` pass on seeds 1 to 3. ``verification.rst``
says how each case is placed and which ones sweep a timing they cannot aim.

.. list-table::
   :header-rows: 1

   * - test
     - steps
     - expected outcome
   * - ``retry_ack_passes_pointer``
     - Send three payload flits. Set the replay timer so that it expires just
       before the ack for the second flit arrives. Repeat with the ack arriving
       after the first replayed flit has left.
     - The replay skips the acked flits and resumes after the ack, or ends.
       Every flit is delivered once and in order.
   * - ``retry_full_window_wrap``
     - Send 1,000 payload flits. Then corrupt every flit from B to A while A
       fills its 64-flit window across the wrap, and stop corrupting.
     - A's first good header acks all 64 flits at once. The ack-discard counter
       stays at zero.
   * - ``retry_nak_oldest_wrap``
     - As above, and also corrupt the oldest unacked flit on its way to B.
     - B's NAK names ``last_acked`` and is accepted. A replays all 64 flits in
       order. Nothing is lost or duplicated.
   * - ``retry_lost_nak``
     - Corrupt one payload flit from A to B and the flit from B to A that
       carries the NAK.
     - No second NAK. A's timer replays from the oldest unacked flit. The
       timeout counter goes up by one.
   * - ``retry_corrupt_idle``
     - With nothing unacked, corrupt one idle flit from A to B.
     - B sends one NAK naming the last flit it delivered. A replays nothing.
   * - ``mode_retrain_in_drain``
     - Switch from FEC off to 16 parity with flits packed for 248 bytes
       unacked (acks held back by corrupted headers), and force a retrain
       before the first control flit.
     - The link comes up with FEC off, replays the stored flits, reruns the
       switch and finishes it. No flit packed for 248 bytes is sent at 16
       parity, and no bulk is lost.
   * - ``mode_drain_then_nak``
     - Switch from FEC off to 16 parity with flits unacked, then corrupt the
       first payload flit after the switch.
     - The first control flit leaves only after every 248-byte flit is acked.
       The replay after the switch sends only flits packed for 216 bytes.
   * - ``mode_corrupt_between_controls``
     - During a countdown, corrupt the second control flit and a payload flit
       between the third and fourth.
     - Both ends switch at the same flit. The first new-mode flit passes its
       CRC.
   * - ``mode_all_controls_lost``
     - Corrupt all four control flits of a switch.
     - B stays in the old mode and new-mode flits fail. The replay limit
       triggers a retrain, the link comes up in the new mode and replays from
       the oldest unacked flit. No bulk is lost.
   * - ``retry_ack_during_replay_read``
     - Send one payload flit and hold its ack back until the replay timer has
       expired. Deliver the ack so that it takes effect in the decision cycle
       of the replayed flit, then in each of the three cycles after it.
     - The replayed flit leaves whole with its stored data and is dropped at
       the receiver as a duplicate. The RAM collision assertion stays quiet and
       nothing is lost or duplicated.
   * - ``mode_switch_request_cycle``
     - With FEC off and nothing unacked, write ``MODE_REQ`` for 16 parity so
       that the transmitter's switch request arrives in the decision cycle of a
       new payload flit that fills words beyond 54. Corrupt that flit on the
       lanes and hold the NAK back (corrupt the header carrying it) so that the
       timeout replays it after the switch.
     - The first control flit leaves only after that flit is acked, so it is
       never replayed at 16 parity, and no bulk is lost.
   * - ``retry_abort_with_ack``
     - With flits unacked, force a retrain in the cycle after a header with a
       new ack arrives, once with an ack that leaves flits unacked and once
       with one that acks all.
     - After the retrain the replay starts at the flit after that ack, or
       does not start when all are acked.
   * - ``mode_retrain_before_ack``
     - Leave flits packed for 248 bytes unacked at B, let B request FEC off to
       16 parity, corrupt the sideband acknowledge to B, let A finish its
       countdown, and force a retrain before B's request is sent again.
     - The link comes up with FEC off and both adapters run the switch again.
       No flit packed for 248 bytes is sent at 16 parity and no bulk is lost.
       Both directions end at 16 parity.
   * - ``mode_retrain_follower_done``
     - Let the leader request 16 parity to FEC off, corrupt the acknowledge to
       the leader, let the follower finish its countdown and send flits packed
       for 248 bytes, and force a retrain.
     - The link comes up with FEC off and the switch counts as done. The
       follower's stored flits are replayed at FEC off and no bulk is lost.
   * - ``ll_replay_inserted``
     - Replay flits that carried bulk in words 1 to 15 while LL messages are
       offered in every cycle.
     - Inserted LL flits and stored flits alternate and the replay finishes.
       ``o_ll_ready`` is low in the slot before each reserved slot. Every
       accepted LL message leaves in the next flit slot.
   * - ``bringup_ready_lost``
     - Lose B's READY in the bring-up, so that B sends flits and takes bulk for
       about a resend period before A's ``tx_en`` rises.
     - A delivers none of those flits and acks none of them. Every bulk
       message is delivered once and in order.
   * - ``bringup_late_gap``
     - As above, with a payload flit of B in flight when A's ``tx_en`` rises
       and the flit before it refused.
     - A's first header after the gap carries the NAK with no ack, B replays
       from flit 0, and no assertion of the receive unit fires.
   * - ``bringup_late_full_window``
     - As above, with B's 64-flit window full and only idle flits in flight
       when A's ``tx_en`` rises.
     - A sends no NAK. B's timer replays from flit 0 and nothing is lost.

What the models leave out
-------------------------

- Time, outside the pipeline model. The replay timer fires at any point while
  flits are unacked, early ones included, which covers every timer setting.
  Latencies of the verdict, the header build and the NAK are not modeled, and
  neither is the condition that the worst-case verdict on the first control
  flit precedes the switch. The pipeline model has cycles on A only, with
  channels of any delay.
- CRC escapes. Every corruption is caught, so a wrong but accepted header is
  not modeled.
- Credits, segments, LL content and FEC. Retrain is instantaneous and loses all
  flits in flight.
- In the replay model, LL messages beyond the first five, flits without a
  message (they take decoder slots but no number), corrections of the number,
  a flit read three times, and a link-up while reads are still in the decoder.
- In the mode-switch models, the sideband messages (the agreement is one
  event per adapter, and lost or repeated requests are left out), the leader
  tie-break, a switch between modes of equal slot space (a width switch), lane
  repair and a second switch. The two-direction model leaves out the replay
  limit, because a retrain may start at any time, and it runs at the reduced
  sizes given in its section.
- In the pipeline model, x8 and mode switches (slots of 8 cycles read and store
  every other cycle, which only widens the distance between a store and a
  later read of the same beat), control flits (they take replay slots like
  inserted flits), the tables of packed end and LL flag per entry (written in
  the decision cycle of a new flit and read at the replay pointer), ``i_init``,
  the receive pipeline of B, and a plan made before a switch request that
  leaves during the wait (``kd_pack_slot`` moves ``sw_seq_r`` to it).
- In the late bring-up model, how late A is, and with it the number of B's
  timeouts before A is up and the replay limit. It also leaves out a retrain or
  link-down of either adapter while A is down, a mode switch or lane repair
  that B starts before A is up (the control words that early flits keep), the
  LL messages and credits of early flits, and flits of the previous link, which
  the ``init`` refusal covers.
- Fairness. The liveness property says that completion stays reachable from
  every state. It gives no bound on the number of replays.
- Larger sizes. A first version of the retry model, with three flits in flight,
  ten payload flits from A, three from B and no merging of idle flits, passed
  about 40 million states without error and without finishing in ten minutes.
  It was cut down to the sizes above. The pipeline model with four payload
  flits and a timeout of 5 cycles explored about 2.3 million states without
  error, and its liveness search had not finished after five minutes. The two-direction model with two
  payload flits each way, a window of 2 and three slots to the switch passed
  2.8 million states without error with its queue still growing, and a version
  with one payload flit and one flit in flight each way and a replay limit in
  place of free retrains did the same. The late bring-up model with three
  flits in flight each way passed 17.8 million states without error in 300
  seconds, with about 2.8 million states still queued. With four payload flits
  from B and two in flight it finished with 2,658,886 states and no error in
  85 seconds. The model keeps three, one more than a window, so a new flit
  still follows the recovery.
