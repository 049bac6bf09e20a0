Link control, lanes and sideband
================================

Each adapter has 18 transmit and 18 receive lanes of 32 bits per cycle, a sideband of one byte per cycle
each way, and a training controller (``kd_train``) that decides what the lanes carry. The lane layer
(``kd_lane``) stripes beats onto the lanes, mirrors logical lanes onto spares, deskews and maps the receive
lanes, and finds the flit boundary. These notes give the sideband messages, the training words, the
bring-up sequence and what happens at a mode switch, a lane repair, a retrain and a link-down.

Lanes
-----

Logical lane ``l`` carries bits ``[32l +: 32]`` of a beat at x16. At x8 logical lanes 0 to 7 carry the low
half of the beat in the first cycle and the high half in the second. The transmit lane map gives every
physical lane a source: a logical lane, or nothing (the lane sends zeros). Physical lanes 0 to 15 normally
carry logical lanes 0 to 15, and a spare (16 or 17) carries a copy of the logical lane that it stands in for.
A mirrored logical lane keeps going out on its old lane as well, so the receiver can move over at any flit
boundary.

The receive side has, per logical lane, a select of one of the 18 deskewed physical lanes. Reversal
(physical lane ``i`` wired to the peer's lane ``17 - i``) is only a particular select, found in training.

.. list-table:: Receive pipeline (x16)
   :header-rows: 1

   * - stage
     - content
   * - 1
     - input register of all 18 lanes
   * - 2
     - deskew: per lane a delay line of 4 registers and a tap select (0 to 4 cycles)
   * - 3
     - lane select, beat assembly, flit-start count; raw beat to the decoder, the link receiver and the LL tap

A word at the receive pins of the latest lane leaves as part of a raw beat 3 cycles later. At x8 the beat
leaves 3 cycles after its second half. On the transmit side a beat from the encoder is at the pins 2 cycles
later, and ``o_tx_flit_start`` is high in the cycle in which the first word of a flit is at the pins.

The receive mode changes at a flit boundary. The link receiver names the flit number at which the new mode
starts (from a control flit whose CRC passed), and the lane layer assembles that flit and all later ones with
the new width and labels them with the new FEC mode.

Flit alignment
--------------

Flits start at an agreed boundary after training: the transmitter sends end-of-training words on every lane
until its first flit, and the first cycle in which no active logical lane carries an end word is the first
cycle of flit 0. The receiver takes the first cycle in which one half of the active logical lanes (0 to
7 or 8 to 15 at x16, 0 to 3 or 4 to 7 at x8) carries no end word. A data word of flit 0 can pass for an
end word, and an end word can be corrupted, so one lane alone must not move the boundary. From then on a
flit takes 4 cycles at x16 and 8 at x8, and ``o_rx_flit_num`` counts flit slots from 0. Because flits
follow each other without a gap while the link is up, the boundary never needs to be found again. The
``lane_train_end_lookalike`` test puts a data word that reads as an end word into beat 0 of every flit,
at bring-up and after a retrain.

A receiver that has lost the boundary (a slipped lane word, a missed mode switch, or a peer that stopped
sending flits) sees only failing flits. The lane layer judges every flit: it fails when the decoder finds
it uncorrectable, or when its CRC fails after correction. The link receiver reports a failed CRC 3 cycles
after the flit's decoder status, or up to 5 cycles when the CRC correction term takes two passes, and a
later flit's report can then come first. The lane layer judges every flit 6 cycles after its status and
gives each failed CRC to the oldest clean flit that is at least 3 cycles old and has not failed yet, so the
runs count every failure, although two close flits can swap places in them. The alignment counts as lost
after either of two runs:

- 8 flits in a row that the decoder finds uncorrectable;
- 256 flits in a row that fail either way. A flit that passes ends both runs, and a flit that is corrected
  or clean but fails its CRC ends only the first.

With FEC on nearly every misaligned flit is uncorrectable, so the short run applies. With FEC off every
status is clean and only the CRC can tell, and the same holds for the all-zero flits of a peer in reset,
which form a valid codeword in every mode. A long error burst looks exactly like a lost boundary to the
CRC, so the long run is made longer than the bursts that the replay recovers by itself (the
``lost_ack_timeout`` test drops 250 flits in a row and must recover without a retrain).

While the link is up a lost alignment starts a retrain in the cycle it is reported. Counted from the first
cycle of the first failing flit at the receive pins, the retrain starts within these bounds:

.. list-table::
   :header-rows: 1

   * - run
     - bound
     - x16
     - x8
   * - 8 uncorrectable flits
     - 8 flit slots plus 44 cycles
     - 76 cycles
     - 108 cycles
   * - 256 failed flits
     - 256 flit slots plus 44 cycles
     - 1,068 cycles
     - 2,092 cycles

The 44 cycles are the LL verdict limit of 40 cycles after a flit's last beat, which bounds the flit's
decoder status and CRC result as well, and the registers from the result to the retrain. The lane layer's
verdict 6 cycles after the status stays inside that limit, because the decoder budget in the architecture
notes puts the status well ahead of it. A random flit is
taken for a good one with a probability near 2^-32, so a misaligned receiver cannot stay up. Random errors
do not end the alignment in practice, because 8 uncorrectable flits in a row at a rate of one in 1,000
have a probability near 10^-24.

A retrain under a long burst is harmless. The link layer keeps its window through the retrain (see the
retrain section), so every bulk message is still delivered exactly once and in order.

The lane and training testbench moves the flit boundary of one direction by one cycle and times the retrain
(``lane_train_align_lost_off`` with FEC off, ``lane_train_align_lost_p16`` with 16 parity). Its stand-in
decoder gives each status one cycle after the flit's last beat, and each test allows the run length in
flit slots plus 16 cycles. At x16 and seed 1 they measure 1,035 cycles (limit 1,040) and 43 cycles (limit
48). At the top level ``align_lost_fec0`` and ``align_lost_fec16`` measure 1,036 and 60 cycles from the
slip to the retrain.

Training words
--------------

During training every transmit lane sends one training word per cycle. The count is common to all lanes
and increases by one per cycle, so the receiver reads the skew between lanes directly from the counts.

.. list-table:: Training word
   :header-rows: 1

   * - bits
     - field
   * - [31:24]
     - code: ``0xC5`` training, ``0x3A`` end of training
   * - [23:21]
     - zero
   * - [20:16]
     - transmit physical lane, 0 to 17
   * - [15:8]
     - count
   * - [7:0]
     - check: ``code ^ {lane[2:0], lane} ^ {count[3:0], count[7:4]} ^ 0x96``

A receive lane locks after 8 training words in a row with a correct check, the same lane number and
counts that increase by one. A stuck lane never locks, because its count does not move.

Sideband
--------

Messages are 8 bytes long and are sent on 8 consecutive cycles with the valid high, followed by at least
one idle cycle. A receiver drops a message that is cut short by a low valid or whose CRC fails.

.. list-table:: Sideband message
   :header-rows: 1

   * - byte
     - content
   * - 0
     - type; bit 7 set marks an acknowledge of the request type in bits [6:0]
   * - 1
     - sequence number of the request (an acknowledge echoes it)
   * - 2 to 6
     - payload, 40 bits, byte 2 holds bits [7:0]
   * - 7
     - CRC-8 (polynomial ``x^8 + x^2 + x + 1``, initial value 0) over bytes 0 to 6

Payload bits that a message does not define, including the whole payload of a message listed with none, are
sent as zero and ignored by the receiver.

Every request is acknowledged. Only one request is outstanding per direction. A request is sent again after
512 cycles without its acknowledge, and fails after 8 sends, except the parameter request, which is sent
again without limit. A request whose sequence number repeats the last one accepted is a duplicate: the
receiver sends its stored acknowledge again and does not act on it. The parameter request always uses
sequence 0 and is never treated as a duplicate, because it starts a new exchange.

.. list-table:: Requests and acknowledges
   :header-rows: 1

   * - type
     - request payload
     - acknowledge payload
   * - ``0x11`` PARAM
     - [0] leader strap, [3:1] requested mode (``MODE_REQ``), [6:4] capabilities (x8, 8 parity, 16 parity),
       [15:8] tie-break value
     - [0] accepted
   * - ``0x22`` MAP
     - [17:0] transmit lanes of the peer that the sender cannot receive (bad or retired), in the peer's
       transmit numbering
     - none
   * - ``0x33`` RETRAIN
     - [0] switch unfinished, [3:1] mode before the switch, [6:4] mode last agreed
     - the same three fields of the receiver, and [7] set when the receiver was up or retraining
   * - ``0x44`` SWITCH
     - [2:0] target mode
     - [0] accepted, [1] busy, ask again later (clear with [0] clear: lost to the leader)
   * - ``0x55`` REPAIR
     - [3:0] logical lane
     - [0] accepted, [1] spare used (0 for lane 16, 1 for lane 17), [2] refused because the receiver is not
       up (with [0] clear and [2] clear: no spare free)
   * - ``0x66`` DOWN
     - none
     - none
   * - ``0x77`` READY
     - none (the receiver is configured and looks for the first flit)
     - none
   * - ``0x08`` ALIVE
     - none (sent on an idle sideband, never acknowledged)
     -

ALIVE is not a request. It has sequence 0, gets no acknowledge and does not count as the last request
accepted, so it never makes a later request look like a duplicate. From the lock step of a bring-up until
the link goes down, in every state from train to up, switch, repair and retrain, an adapter sends ALIVE when
its sideband transmitter has sent nothing for 256 cycles. A live peer is therefore never silent for more
than 265 cycles.

Leadership is the ``i_leader`` strap. Exactly one adapter should have it set. If both straps are equal,
the adapter whose tie-break value is larger acts as the leader. Both values come from free-running
counters, so equal straps are only a fallback.

Bring-up
--------

Bring-up starts when ``CTRL.LINK_EN`` is set.

1. Parameters: both adapters send PARAM and acknowledge the peer's PARAM. The leader's requested mode is
   used, or x16 with FEC off if either side lacks a capability it needs.
2. Lock: all 18 lanes send training words. The controller waits until all 18 receive lanes are locked, or
   256 cycles after the first lane locked. The first lock shows that the peer trains as well, so a peer that
   starts late (after a lost acknowledge) does not make good lanes look bad.
3. Deskew: the counts of the locked lanes are compared. Each locked lane in turn is tried as the latest
   lane, and the one that brings the most lanes within 4 cycles of it sets the skews. After the delay lines
   settle, the deskewed counts are checked for 16 cycles. A lane that is not locked, is out of range, or
   fails the check is bad.
4. Orientation: a good lane whose training word carries its own number votes for a straight connection, one
   that carries ``17 - i`` votes for reversal, and the majority wins. Lanes that disagree with it are bad.
5. Map report: each adapter sends MAP with the peer transmit lanes that it cannot use, translated through
   the reversal, together with lanes retired by repair since the last bring-up.
6. Assignment: once both reports are known, both adapters compute the same width and lane assignment for
   each direction. x16 is used when, in both directions, the bad lanes among 0 to 15 are no more than the
   good spares. Otherwise x8 is used when the bad lanes among 0 to 7 are no more than the good lanes among
   8 to 17. Otherwise the bring-up fails and starts again after a pause. Logical lane ``l`` stays on lane
   ``l`` when that lane is good, and otherwise takes the next free good lane in the order 16, 17, then 15
   down to 8 (the last ones only at x8). The x16 assignment is kept whenever the lanes allow it, so a later
   switch to x16 finds every logical lane placed.
7. Start: the link layer gets ``init``, the receiver starts looking for the end words and sends READY, and
   the transmitter sends end words for at least 128 cycles and until the peer's READY has arrived, then
   raises ``tx_en``. The first flit follows the last end word. Waiting for READY matters when one adapter
   finishes its map exchange much later than the other, for example after a lost acknowledge.
8. The link is up when the receiver has found flit 0.

The mode of the bring-up, fitted to the lanes, is written back to ``MODE_REQ``, and a write to
``MODE_REQ`` made before the bring-up does not start a switch afterwards.

Bring-up time
~~~~~~~~~~~~~

A bring-up is timed from the later of the two cycles in which the adapters enter the param state
(``STATUS`` link state 1) to the first cycle in which ``o_link_up`` is high at both. It takes at most
1,115 + 3D + 2L cycles, where D is the sideband delay and L the delay of the latest lane (channel, skew
and any slip), one way each and in cycles. The bound holds when D is at most 91 cycles, the lanes allow x16 or x8,
and nothing else happens in the bring-up: no reset, ``LINK_EN`` change, retrain, sideband error, lane slip,
or data word that passes for an end word. A lane that never locks is allowed.

The bound is the sum of the counts of ``kd_train`` along the longest path. The earlier adapter's PARAM can
just miss the later one and is sent again one resend period (513 cycles) later. The lock step waits up to
256 cycles after the first of 8 training words that lock a lane, the skew search and check take 48 cycles,
the lane assignment 18 and the end words 129. Three sideband crossings lie on that path (the acknowledge of
the late PARAM, and a MAP with its acknowledge), each at most 10 + D cycles from the send after up to 26
cycles behind other messages, the training words and flit 0 each cross the lanes once, and the link
layer's first flit and the flit 0 search take at most 16 cycles. At the top level with ``PHY_DLY=8`` and no slip (D =
8, L = 12) the bound is 1,163 cycles, and with ``PHY_DLY=32`` (D = 32, L = 36) it is 1,283 cycles.

The ``lane_train_bringup_bound`` test enables the second adapter in the cycle after the first one's PARAM
has reached it, with one lane stuck in each direction, and measures 1,075 cycles against its bound of 1,175
(D = 12, L = 12). The other lane and training tests check their first bring-up against the bound as well, except
``lane_train_sb_errors``, whose sideband errors lie outside it.

Mode switch
-----------

A write to ``MODE_REQ`` while the link is up sends SWITCH with the new mode. The peer accepts unless it is
switching already (it answers busy, and the request is sent again 512 cycles later). When both adapters
have a SWITCH out at once, the leader refuses the follower's request and the follower accepts the
leader's, dropping its own. Once a switch is agreed, each adapter asks its own transmitter for it
(``sw_req``). The transmitter runs the control-flit countdown, and the receiver at the far end switches at
the flit named by the control flits. The switch is finished for an adapter when its transmitter reports
``sw_done`` and its receiver runs in the new mode. A mode that the peer accepted is written back to
``MODE_REQ``. A write that asks for the current mode ends at once, and a write asking for x16 when the lanes
allow only x8 is ignored.

Lane repair
-----------

The receiver counts corrected symbols per physical lane from the decoder status positions (byte ``b`` of a
beat rides logical lane ``b/4`` at x16 and ``(b/4) mod 8`` at x8), through the lane map that the flit was
received with. ``CNT_LANE_ERR`` shows the same counts.

1. A used lane reaches ``REPAIR_THRESH`` (0 turns repair off). The receiver sends REPAIR for the logical lane
   on it. A repair waits while a mode switch is in progress.
2. The transmitter mirrors the logical lane onto a free good spare and acknowledges with the spare's number.
3. The receiver compares the spare with the old lane until 4 equal words in a row arrive (at most 1,024
   cycles), then moves the logical lane to the spare in the last cycle of a flit. The old lane is retired.
4. If no spare is free, the transmitter refuses. At x16 the receiver retires the lane and retrains, and the
   retired lane then counts as bad, which brings the link up at x8 when the lanes allow it. At x8 the lane is
   left in use.

Retired lanes stay retired through retrains and are cleared by the next bring-up.

A repair runs only while both adapters are up, and a refusal from a peer that is retraining or going down
never counts as an answer about its spares:

- A REPAIR request is sent only from a cycle in which the adapter is up and stays up. It never starts in the
  cycle in which a retrain or link-down starts, which includes the cycle of a RETRAIN or DOWN indication, and
  a request still open when one starts is cancelled.
- An adapter that receives REPAIR while it is not up, or in the cycle in which its own retrain or link-down
  starts, mirrors nothing and answers with [0] clear and [2] set.
- The requester acts on an acknowledge only while it is up and waiting for it. [0] set starts step 3, and
  [0] and [2] both clear is step 4. With [2] set the request ends with no other effect: no lane moves or is
  retired, no retrain starts, and the lane is asked for again no earlier than 512 cycles later if its count
  is still at the threshold.
- A repair that a retrain or link-down cuts before step 3 has moved the lane is dropped. The lane is not
  retired, the assignment of the retrain ends the peer's mirror, and the count of every lane starts again
  from zero at the lock step.

The ``lane_train_repair_retrain`` test raises a lane's count to the threshold in the cycle of the RETRAIN
indication and checks that no REPAIR is sent, no lane is retired and the link comes back at x16.

Retrain
-------

A retrain starts on a request of the link layer (replay limit), a lost alignment, ``CTRL.RETRAIN``, a
repair without a spare, or a RETRAIN request from the peer. The controller pulses ``abort``, lowers
``tx_en`` and ``rx_en``, sends RETRAIN with its switch state, and runs steps 2 to 8 of the bring-up
without ``init``. ``link_down`` stays low, so link-layer state survives.

The link layer sees a retrain as follows:

- The transmitter keeps its sequence numbers, acks and stored flits. After the retrain it replays from the
  oldest unacked flit, and new payload flits wait until that replay has sent the newest stored flit.
- A payload flit that the abort cuts at the transmit pins has already taken its sequence number and its
  bulk from the queues, so it is stored whole and the replay resends it. The receiver never delivered it,
  because its last beats did not arrive or its CRC failed.
- The receiver keeps its expected sequence number and cumulative ack. Flits of the replay that it already
  holds are duplicates and are dropped, and delivery goes on from the first one it lacks.

The top-level tests ``retrain_replay``, ``retrain_replay_p8`` and ``retrain_switch`` retrain in the middle
of replays, multi-flit messages and mode switches, and check these rules.

The link comes up in the mode last agreed. When either adapter reports an unfinished switch, the pair of
modes comes from the adapter that reports it (from the leader when both do), and the link comes up in the
one of the two modes with the larger slot space. When that is the old mode, both adapters run the switch
again without a new sideband exchange. When the slot spaces are equal or the new mode has more, the switch
counts as done.

A switch is agreed only in a cycle in which the adapter stays up, so the switch state that its RETRAIN
message or acknowledge reports is the one it acts on. A SWITCH request that arrives in the cycle in which a
retrain or a link-down starts is answered busy. An accepting acknowledge that arrives in that cycle is not
acted on, and the requester gets the switch from the retrain exchange instead, because the peer reports it
unfinished. The ``retrain_switch.s9`` test lands a retrain on the arrival of a SWITCH request.

A retrain that is not up again within 16,384 cycles of its start fails and takes the link down.

Replay after a NAK
------------------

A NAK starts a replay from the flit after its ack, as ``interface.rst`` states. The transmitter acts on a
peer header only once the flit's CRC result is known, which comes after the decoder, so headers take effect
some tens of cycles after they reach the receive pins. Acks that follow the NAK are applied in the same
order once they take effect: one that reaches or passes the replay pointer moves it to the flit after the
ack, and one that covers ``newest_sent`` ends the replay. Seen at the pins, the replay's first flit can
therefore be any flit from the one after the NAK's ack to the one after the latest ack that reached the
receive pins before it, and a check at the pins must accept all of them.

This happens whenever the error that opened the episode hit a flit that did not stop later payload flits,
for example an idle flit. In ``replay_goodput`` (seed 1) a NAK naming 650 reaches A's receive pins at cycle
32627, acks for 651 and later follow it as B receives the new flits, and A resends 651 at cycle 32664 and
the flits after it up to its newest, all of which B drops as duplicates.

Link-down
---------

The link goes down when ``CTRL.LINK_EN`` is cleared (the adapter also sends DOWN), when DOWN arrives, when the
peer sends PARAM in the align state, up or retraining (the peer has restarted), when the peer's sideband is
quiet, when a retrain fails, or when a sideband request runs out of retries. The controller pulses ``abort``,
raises ``link_down`` and holds it for a 64-cycle drain. It then waits at least 256 cycles and, if
``CTRL.LINK_EN`` is still set, starts a new bring-up once the AXI subordinate has answered every request
that was open at the link-down (``i_drain_busy`` low). A bring-up from the disabled state waits for the
same signal.

Peer restart
~~~~~~~~~~~~

When adapter B is reset alone, its sideband goes quiet and its lanes send zeros. Adapter A sees it in
three ways:

- In every state from the lock step to up, switch, repair and retrain, A takes the link down when no good
  sideband message has arrived for 2,048 cycles. This rule alone gives the bound: A's link goes down at most
  2,048 cycles plus the sideband delay plus 4 cycles after B's reset, however long B stays in reset.
- While flits flow, B's zero flits fail their CRC, so A's alignment counts as lost and A starts a retrain
  within the bound of the flit alignment section. The link stays in retrain until one of the other rules
  takes it down.
- When B leaves reset with ``LINK_EN`` set, its PARAM takes A's link down at once if A is in the align
  state, up or retraining, and starts a new bring-up if A is in the param or train state.

A silence of 2,048 cycles means that about seven ALIVE messages in a row were lost, so sideband errors
alone do not take the link down. The ``lane_train_peer_reset`` test holds one adapter in reset for 6,144
cycles in each of the up, switch, repair and retrain states (the last after the RETRAIN exchange has
finished) and measures 1,810 to 2,048 cycles from the reset to the other adapter's drain, with a 12-cycle
sideband. The shortest is the reset in the up state, which lands on the third byte of a sideband message,
so the message is cut and the silence counts from the one before it.

LL copies at an abort
~~~~~~~~~~~~~~~~~~~~~

At an abort (retrain or link-down) ``kd_ll_port`` gives the copy of a flit that is still open, its last beat
not yet taken, an aborted verdict at once, and the receive path gives that copy none. The decoder and the
joiner drop the open flit. A last beat that comes with the abort completes its flit: both keep it, and the
joiner gives its copy a verdict later, as for any flit. At x8 the copy of the LL window is open from raw beat
2 to the last beat in the same way, and its aborted verdict follows the one of the beat 0 copy.

After the abort the receive path drains. The decoder and the link receiver each raise ``o_idle`` when they
hold no flit and have no LL verdict, status or final copy still to issue.

.. list-table::
   :header-rows: 1

   * - port
     - low from
     - high again
   * - ``kd_rs_dec.o_idle``
     - the cycle after an accepted beat 0
     - the cycle after the last corrected beat and the status of every flit held have left
   * - ``kd_link_rx.o_idle``
     - the cycle after a raw beat 0 that is taken
     - the cycle after the flit's CRC term has been joined, its verdict given and its final copy taken
   * - ``kd_link_rx.o_drained``
     - the cycle after a link-down cycle in which a flit is held
     - the cycle after the last flit held in a link-down cycle has retired

Once both idle signals are high after the lanes have stopped, no verdict can come from the receive path
for a copy already emitted. When the link comes up again before that and flits keep arriving, the idle
signals stay low, so the joiner also keeps a drain marker per flit slot. A slot is live from its raw beat 0
until it retires, which takes its CRC term joined, its corrected beat 0 passed (at x8 its corrected beat 2
as well) and its final copies, if any, taken from the final copy queue. A cut flit frees its slot at the abort. Every slot that is live in a
link-down cycle is marked, and ``o_drained`` is high while no marked slot is left. Slots taken after the
link-up are never marked, so new traffic does not hold the drain back.

``kd_ll_port`` gives every copy still pending from a link-down an aborted verdict once the receive path
has drained. The adapter feeds it ``rx_drained``, which is ``o_drained`` or the AND of the two idle
signals.

LL repeats
~~~~~~~~~~

The joiner gives LL verdicts out of flit order, within two cycles of the decoder status. To apply the
repeat rule of ``interface.rst`` at the join, it keeps the raw type, LL bit and message number of each slot
from raw beat 0 and corrects them with the status error list (position 0 for the header, 6 and 7 for the
number) when the status arrives. For a flit read at x8 it also keeps raw words 32 and 33 from raw beat 2,
corrected from positions 128 to 135, and the speculative copy of the LL window that the LL port made a cycle
after that beat. The window of delivered numbers is one register set: the highest number,
a 32-bit map and a valid bit. In the cycle of a join the joiner subtracts the slot's number from the
highest, tests the map bit, gives the verdict and writes the updated window, so the next join sees it. A
flit with a message in both positions is checked twice in the same cycle, the LL window against the window
that the beat 0 check left, and gives its two verdicts on the two verdict lanes.
Link-up clears the window. A repeat gets reason 3 and its final copy is dropped from the queue.

Flits of the previous link
~~~~~~~~~~~~~~~~~~~~~~~~~~

In this section the link-up is the ``init`` cycle of bring-up step 7, not ``o_link_up``, which comes at
least 128 cycles later. In the ``init`` cycle the joiner clears its window, both receive units mark the
flits of the previous link, and the transmitter clears its counters.

At the ports a link-up never finds a flit of the previous link. A link-down holds its 64-cycle drain and
then waits at least 256 cycles. The bring-up after it needs a PARAM exchange with its acknowledge (at
least 16 cycles), 8 training words to lock, the 48-cycle skew search and check, a MAP exchange with its
acknowledge (at least 16 cycles) and the lane assignment (at least 8 cycles). So ``init`` comes at least
about 416 cycles after the abort, with no channel or sideband delay. A retrain gives no ``init``. The
receive path holds at most 16 flits, gives a verdict within 40 cycles of a last beat, and drained within
120 cycles in the ``link_rx`` tests. In every simulation of ``kd_adapter`` the assertion
``a_init_drained`` checks that ``init`` comes only while ``kd_link_rx.o_drained`` is high, and
``a_init_rx_idle`` checks that the decoder and the link receiver are both idle then. The ``link_rx`` unit
tests drive ``init`` directly and do not reach these two assertions.

The receive unit does not rely on that timing. A flit of the old link that is still in the decoder at
``init`` carries a message number, a sequence number and header fields of the old link, and the unit
refuses it:

- The joiner marks every slot whose flit is live and not yet joined, including a flit still open on the
  raw side. A marked flit is joined as a repeat would be: its copy gets reason 3 when its CRC passes and
  reason 2 otherwise, its final copy is dropped, and the window is left as it is.
- A join in the ``init`` cycle is not marked and reads the old window, but the clear has priority over
  its window write, so the window is empty in the next cycle (``a_window_init``).
- ``kd_rx_order`` marks every slot whose raw beat 0 was taken and whose flit is not yet decided. A marked
  flit is decided in its turn, but it is not delivered, causes no NAK, and its ack, credit and control
  words are dropped.
- A flit decided in the ``init`` cycle is not marked. The clear has priority over its sequence advance,
  error episode, NAK, ack and credit, but the flit keeps its delivery and its control word.
- A raw beat 0 taken in the ``init`` cycle belongs to the new link in both units, and its slot is not
  marked.

A mark is cleared when the slot takes its next flit. ``link_rx_stale_up`` brings the link up with six
flits of the old link in the decoder, whose statuses come after the link-up.

A flit decided in the ``init`` cycle or before it is still delivered when its corrected beats reach
``kd_rx_unpack`` after the link-up, so its lines enter the class buffers that ``init`` cleared, and a
control word of a flit decided in the ``init`` cycle still reaches the lane layer. The receive unit does
not handle this case (``known_issues.rst``). At the ports ``a_init_rx_idle`` checks that no flit is
left in the decoder or the link receiver at ``init``.

Flits ahead of the own link-up
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver looks for flit 0 from the end-word state, but the bridges count the link as down until the
own transmitter raises ``tx_en``. When the peer's transmitter starts first, which happens when the peer's
READY was lost and is sent again a resend period later, the peer's first flits arrive while the
bridges would still drop their lines. ``kd_rx_order`` therefore marks every slot whose raw beat 0 is taken
while ``link_down`` is high. A marked flit is decided in its turn, but it is not delivered and causes no
NAK, neither as a gap nor when its CRC fails. Its ack and credit words are used as those of any flit whose
CRC passes (the peer has received nothing of this link yet), and its control word reaches the lane layer,
so a mode switch that the peer starts after its own link-up is followed. The LL joiner takes no notice of
the mark: an LL message in such a flit is copied, joined and committed as any other, and a replay of the
flit carries fresh LL content or none.

Nothing of the new link is delivered before ``tx_en`` rises, so the first headers of the late adapter still
ack 1023. The first payload flit taken after that is ahead of sequence 0 and opens an error episode, and the
peer resends from sequence 0 after the NAK. A peer that has 64 flits unacked sends no new ones and replays
on its own ``REPLAY_TIMEOUT`` instead. ``a_early_quiet`` checks that a marked flit delivers nothing and
causes no NAK. A retrain keeps ``link_down`` low, so no flit is marked in a retrain.

Slot reuse
~~~~~~~~~~

The joiner reads the outcome of a slot until the final copy of its flit leaves the queue, so the slot must
have retired before the decoder gives it to the next flit. The lanes never wait for the decoder, and a slot
is taken again 61 cycles after the last beat of its flit at x16 (16 slots of 4 beats, less 3) and 121
cycles after it at x8. In the latency budgets of ``architecture.rst`` a flit's beat 0 leaves the decoder at
most 26 cycles after its own last beat came in (status 22, first beat 4). The decoder sends its beats in
flit order, so a slower flit ahead can hold it back, but only until that flit's last beat is out, at most
29 cycles after that earlier last beat came in. The final copy queue holds at most one copy per flit at x16
and two at x8 (beat 0 and the window), and a final copy that owes no poison verdict starts by its fourth
waiting cycle (``architecture.rst``). Both fit well inside 61 cycles, but they rest on budgets and no proof
bounds them. The assertions ``a_reuse_after_copy`` and ``a_reuse_after_retire`` of ``kd_ll_join`` check the
order in every simulation.

Link states
-----------

.. list-table:: ``STATUS`` link state
   :header-rows: 1

   * - value
     - state
     - meaning
   * - 0
     - disabled
     - ``LINK_EN`` clear, lanes send zeros
   * - 1
     - param
     - parameter exchange
   * - 2
     - train
     - lock, deskew, map report and assignment of a bring-up
   * - 3
     - align
     - end words sent, waiting for flit 0
   * - 4
     - up
     - flits flow
   * - 5
     - switch
     - up, a mode switch agreed with the peer is unfinished
   * - 6
     - repair
     - up, a lane repair is in progress
   * - 7
     - retrain
     - any training step of a retrain
   * - 8
     - drain
     - link-down drain
   * - 9
     - down
     - pause before a new bring-up, and the wait for the AXI drain

``link_down`` is high from a link-down until ``tx_en`` rises in the align state of the next bring-up, and
stays low through a retrain. ``LANE_STATUS`` and ``STATUS.spares`` describe the
receive side: the bad lanes are receive physical lanes, and a spare entry names the logical lane read from
the peer's spare transmit lane 16 or 17.

Testbench figures
-----------------

The lane and training testbench (``dv/unit/train/tb_lane_train.sv``) joins two lane layers and controllers
through a lane model with 8 cycles of delay, random skew of 0 to 4 cycles per lane, reversal, stuck lanes and
a 12-cycle sideband. It measures 3 cycles from the receive pins to the raw beat at x16.
