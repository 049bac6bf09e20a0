Microarchitecture
=================

The adapter is one module, ``kd_adapter``, on one clock and one synchronous reset. The transmit path is a
fixed-rate pipeline that emits a flit in every flit slot, and the receive path is a fixed-rate pipeline with
no backpressure into the lanes. Credits guarantee space in every receive buffer, so nothing between the
packer and the receive buffers can stall.

.. code-block:: text

   AXI sub/mgr --+                                                       +--> AXI sub/mgr
   AXI4-Stream --+--> kd_link_tx ---> kd_tx_fec ---> kd_lane ==lanes==>  |
   LL in --------+    (msgq, packer,   (CRC, RS       (stripe, map,      |
                       retry)           encoder)       spares)           |
                                                                         |
   lanes ==> kd_lane ---> kd_rs_dec ---> kd_link_rx ---> class buffers --+--> AXI4-Stream
             (deskew,  |  (syndromes,     (CRC check, sequence,
              align)   |   fast path,      NAK, segments, LL joiner)
                       |   BM, Chien,
                       |   Forney)
                       +--> kd_ll_port (LL tap) --> LL out, verdicts

   kd_train (sideband, link states)   kd_regs (APB, counters, interrupt)

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - folder
     - job
   * - ``kd_axi_bridge``
     - ``rtl/bridge``
     - AXI subordinate and manager ports to and from four class message streams
   * - ``kd_stream``
     - ``rtl/bridge``
     - four stream channels to and from four class message streams
   * - ``kd_ll_port``
     - ``rtl/bridge``
     - LL holding register, LL tap on raw beats 0 and 2, LL output and two verdict lanes
   * - ``kd_link_tx``
     - ``rtl/link_tx``
     - eight transmit class queues (``kd_tx_msgq``), ``kd_flit_packer`` and ``kd_retry``
   * - ``kd_tx_fec``
     - ``rtl/fec``
     - CRC-32 and Reed-Solomon encoder at 512 bits per cycle
   * - ``kd_rs_dec``
     - ``rtl/rs_dec``
     - receive flit buffer, syndromes, fast path, Berlekamp-Massey, Chien, Forney
   * - ``kd_link_rx``
     - ``rtl/link_rx``
     - raw CRC and correction term (``kd_crc_rx``, ``kd_crc_fix``), ``kd_rx_order``, ``kd_rx_unpack`` with
       the line plan (``kd_rx_line_plan``), ``kd_ll_join`` and eight receive class buffers (``kd_rx_msgbuf``)
   * - ``kd_lane``
     - ``rtl/lane``
     - striping, lane map, spares, deskew, flit alignment, training patterns
   * - ``kd_train``
     - ``rtl/train``
     - sideband, bring-up, mode switch agreement, retrain, lane repair, link-down
   * - ``kd_regs``
     - ``rtl/regs``
     - APB4 registers, counters and interrupt

The stream channels' 8 KiB receive buffers are ``kd_rx_msgbuf`` instances inside ``kd_link_rx``, like the
buffers of the AXI classes. Keeping all eight receive buffers together lets one fragment bus feed them and
one credit counter block report them.

Message streams
---------------

Between the bridges and the link layer every class is a stream of messages, each a sequence of 512-bit
lines with start and end marks and a byte count in the last line (``kd_line_t``). A transmit class queue
turns its lines into a window of the next 16 words, from which the packer takes any number of words per
cycle. At the receiver each delivered beat carries up to three fragment descriptors (``kd_frag_t``), and
each class assembles its fragments into lines, starting every message on a new line.

A transmit queue stores message words back to back in a ring of sixteen column RAMs, word ``s`` of the
ring in column ``s mod 16``. The 16 words of a window therefore always lie in different columns, and each
column reads one word per cycle. A column's read address is formed from the packer's take in the same
cycle, so a take still moves the window seen two cycles later. Word counts, ends and byte counts of the
lines stay in flops.

The packer gives the queues the word count of a take (``o_take``, one per class) apart from its enable
(``o_take_en``, one for all classes). The count comes from the plan and the slot state, while the enable
comes from the slot decision, which waits for ``i_ll_valid`` and the replay and control requests. Each
queue computes its pointers, window registers and column read addresses both for the take and for no
take, and the enable picks one of the two at the registers and at the RAM address pins. The enable
therefore passes no compare or subtraction, and the count is ignored while the enable is low.

Transmit path
-------------

1. The bridges write messages into the class queues.
2. The packer starts a flit in every slot. It decides beat 0 as late as it can, so an LL message that
   arrives one cycle before a beat 0 still makes it. Bulk classes share the rest by weighted round robin,
   each within its credit, and the packer follows the segment rules of ``interface.rst``.
   At x8 the planner plans each payload flit as two halves of two beats, words 1 to 31 and words 32 to the
   bulk end. The second half is planned after the first is taken, with and without the LL window, and the
   packer picks one at phase 4 of the slot, from the holding register at that cycle. The second half keeps
   the line count, deficits and turn of the flit, and the offers of every class are cut again to the lines
   left at its start. The second half is decided at phase 4 whatever ``tx_en`` does, so a flit cut by an
   abort is stored with all four beats of its own.
3. Payload flits get the next sequence number and are written to the replay buffer beat by beat, with their
   packed end and whether LL rode beat 0. A replay reads the type of the stored header, and sends the
   window of a stored type 3 flit as a null segment.
4. During a replay the bulk comes from the replay buffer and the header is built new.
5. ``kd_tx_fec`` inserts CRC and parity, and ``kd_lane`` stripes the beat onto the lanes.

Receive path
------------

1. ``kd_lane`` registers the lanes, deskews, maps logical lanes and delivers beats with a flit number.
2. ``kd_ll_port`` reads beat 0 straight from the lane layer and emits the LL message before any check. At x8
   it reads beat 2 in the same way for the LL window.
3. ``kd_rs_dec`` buffers the flit, computes syndromes as beats arrive and solves each codeword, on the fast
   path for up to two errors per codeword and otherwise through Berlekamp-Massey, Chien and Forney. A flit's
   status leaves as soon as it is solved, so statuses can pass each other. Corrected beats leave in flit
   order, and an idle flit read at x16 without an LL message leaves as its beat 0 alone.
4. ``kd_link_rx`` computes the raw CRC at line rate and adds a correction term that is linear in the error
   values, taken from a constant table by position, so the CRC verdict does not wait for corrected beats.
   ``kd_crc_fix`` has eight table look-ups, shared in time. A status with at most four errors per codeword
   takes one pass and its term two cycles. A heavier status takes a second pass in a later free cycle, and
   single-pass statuses go ahead of it, so the fast path keeps its two cycles. The decoder leaves one of
   the two cycles after such a status without a status, so its term comes 3 or 4 cycles after it. The
   decoder holds the beats of such a flit two more cycles, so that its term is in before the unpacker
   needs the flit's verdict.
5. ``kd_rx_order`` decides the flits in slot order as their CRC terms arrive. It keeps the header of every
   flit, corrected with the status error list, so a flit whose CRC passes gives its ack and credit update
   to the transmit side one cycle after its term, without waiting for its corrected beats. The same step
   checks the sequence number, raises the NAK and marks the slot for delivery.
6. ``kd_rx_unpack`` walks the segments of each corrected beat in one cycle and rotates each fragment to its
   line position in the next. Two cycles after a beat leaves the decoder it reads the decision of its flit,
   which is in by then because the decoder holds the beats of a flit whose CRC term takes two passes. In
   the same cycle the line plan (below) is made from the fragments of a delivered flit, and the plan and
   the rotated data are registered together. A class buffer applies its plan one cycle later: it writes
   the first line that the beat completes into its RAM and queues the others. The read register of the RAM
   keeps its line until the next read and is the only output stage towards the bridge. A class buffer
   reads its RAM when that register is empty or its line leaves in the same cycle.
7. LL verdicts leave per flit as soon as the flit's status and CRC term are known.

The verdict of ``kd_ll_join`` leaves without a register in the cycle of the term, so the joiner does not
read its slot tables with the slot of the term. ``kd_crc_fix`` gives the slot of its next term one cycle
early (the slot of its look-up stage), and the joiner reads the entry of that slot from every table into one
register. A raw CRC or a link-up mark written to that slot in the same cycle is forwarded into the register.
The other fields of the entry are complete by then, because the status of a flit comes at least one cycle
before its term is announced. The verdict logic thus starts from registers, and no select bit has to reach
all 16 entries of every table ahead of it.

Receive line plan
~~~~~~~~~~~~~~~~~

Every word of a class buffer line comes from one of three places: the open line of the class as it stood
before the beat, the first fragment of the class in the beat, or its second. ``kd_rx_line_plan`` works out
the lines of all eight classes on these word sources (``kd_word_src_e``, two bits a word) instead of on
data. It holds the state that the lines need, the word offset of each class's open line and whether that
line starts a message, and chains two fragments of one class in a beat through it. Its offsets also
rotate the fragments in ``kd_rx_unpack``. The plan register holds per class (``kd_line_plan_t``):

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - contents
   * - ``lines``
     - 2
     - lines the beat completes, 0 to 3
   * - ``first``, ``second``
     - 3 each
     - one-hot slot of the class's first and second fragment in the beat
   * - ``held``
     - 1
     - the class had a partial line before the beat (assertions only)
   * - ``open_src``
     - 32
     - sources of the open line after the beat
   * - ``lane``
     - 3 x 40
     - sources, start and end marks and byte count of each completed line, in order

The first five fields are reset and are cleared by ``init``. The lanes are data and have no reset. A class
without a fragment in the beat gets no lines and the open line as the source of every word.

Each ``kd_rx_msgbuf`` keeps the open line itself (512 bits) and picks its two fragments out of the three
rotated slots. It builds its next open line, the line of the direct RAM write and each write queue entry
word by word from the three sources, and a queue entry selects its lane on the sources before any data is
moved. The write queue, the RAM and the read side work as before.

A beat that reaches ``kd_rx_unpack`` in cycle t is planned in t+2, and the first line it completes is
written into the RAM at the end of t+3, from the wrapper's rising-edge write port with no register in
front of it. The line can be read in t+4 and the freed count shows it in t+5. These are the cycles of the
buffers that assembled their lines from the fragment descriptors, before the plan.

The bytes of a last line beyond its byte count are not specified. They hold whatever the open line held,
which after a reset can be any value.

``init`` clears the plan register together with the offsets. A beat that is in the plan stage in the
``init`` cycle therefore writes no line into the cleared buffers. Beats in the two stages before it still
reach the buffers after ``init`` (``known_issues.rst``).

Decoder slow path
-----------------

The slow path solves every codeword with errors, and its result is used when the fast path cannot solve
both codewords of the flit. Cycle 0 is the last beat of the flit at the decoder input. The syndromes are
registered in cycle 1, where codeword A (even bytes) enters the solver. Codeword B (odd bytes) waits in a
holding register and enters two cycles later, so the solver takes one codeword every two cycles, which is
the flit rate at x16.

The solver is the reformulated inversionless Berlekamp-Massey algorithm in three ``kd_rs_bm_stage``
instances. A codeword spends exactly two cycles in each stage whatever its data, so the solver latency is
6 cycles for both t and a switch between 8 and 16 parity keeps the output order.

.. list-table:: Iterations of the solver stages
   :header-rows: 1

   * - stage
     - iterations per cycle
     - 16 parity, first + second cycle
     - 8 parity, first + second cycle
   * - 0
     - 2
     - 2 + 2
     - 2 + 2
   * - 1 (``T4_TAP``)
     - 3
     - 3 + 3
     - 3 + 1
   * - 2 (``BYPASS``)
     - 3
     - 3 + 3
     - passes unchanged

A codeword must get exactly 2t iterations, because one more shifts the locator. Stage 1 therefore takes an
8-parity codeword from the end of the first iteration in its second cycle. Stage 0 runs two iterations
per cycle and not three, because its first cycle also carries the codeword select and the t mask. One
iteration is the swap decision (zero test of delta 0 and the sign of k), the buffers that carry it to the
select of every theta element, a variable GF(2^8) multiply and the sum of two products. With the field
polynomial folded in, product bits 2 to 7 sum 17 to 24 partial products in five levels of two-input XOR,
and the sum of the two products adds a sixth.

.. list-table:: Slow path of codeword A (B two cycles later)
   :header-rows: 1

   * - cycle
     - step
   * - 1
     - syndromes registered, stage 0
   * - 3, 5
     - stage 1, stage 2
   * - 7
     - solver result, Chien evaluates positions 0 to 63 and counts their roots over distances 1 to 4
   * - 8
     - positions 64 to 127 evaluated and counted, half 0 counted over distances 8 to 32 and compacted
       into 8 slots
   * - 9, 10
     - Forney values of half 0, of half 1
   * - 11
     - Forney result of A (B in cycle 13)
   * - 14
     - ``o_status``, formed from B and the held A

Stage 2 is entered in cycle 5 (A) and 7 (B), when the fast verdict of the flit is already in
``fast_taken_r``. A codeword of a flit that the fast path solved is marked dropped there and is not
loaded any further. The mark travels with the codeword, in the stage register and then in a 4-cycle
delay line beside Chien and Forney, and it keeps the slow status of that flit from forming. The dropped
codeword keeps its valid, so every codeword reaches the Forney output exactly 10 cycles after it entered
the solver (``a_bm_latency``, ``a_chien_latency``, ``a_slow_latency`` and ``a_solve_latency``).
``a_status_once`` and ``a_status_before_reuse`` of ``kd_rs_dec`` check that every completed flit gets
exactly one status before its slot is used again.

Decoder statuses
----------------

The decoder gives at most one status per cycle. A fast-path status leaves in the cycle after its verdict
and always goes first. A status without FEC or from the slow path that meets it waits in a holding register
of its own, and a slow status also waits for a status without FEC. A status with more than four
corrections in a codeword can need two passes of the look-ups in ``kd_crc_fix``, where single-pass statuses
go ahead of its second pass. In the two cycles after such a status the decoder therefore gives at most one
status, and never another status with more than four corrections in a codeword. A status without FEC or
from the slow path waits in the first of those cycles when a fast verdict is due in the second, and in the
second when the first carried a status. A fast verdict is known to be due from the syndromes, three cycles
ahead.

The CRC term of a single-pass status comes 2 cycles after the status, and that of a two-pass status 3 or
4 cycles after it. The assertions ``a_crc_term_bound`` and ``a_two_pass_apart`` of ``kd_rs_dec`` check the
status rule in every simulation, and ``tb_rs_dec`` checks the bound on the terms of a ``kd_crc_fix`` fed
with the decoder's own statuses. In ``tb_rs_dec`` on seeds 1 to 3 a status without FEC left at most 3
cycles after its last beat (2 without the rule), and the slow path stayed within its budget of 18.

The rule also keeps the flit decisions ahead of the beats. ``kd_rx_unpack`` reads the decision of a flit
two cycles after each of its beats leaves the decoder (``a_decision_ready``), and ``kd_rx_order`` takes
the decision in the cycle of the flit's CRC term once every older flit is decided. The first beat of a
flit leaves 2 cycles after a single-pass status at the earliest and 4 cycles after a two-pass one, which
is no earlier than its term. Every flit is therefore decided by the cycle in which its first beat leaves,
two cycles before the unpacker reads the decision. An older flit has left the decoder before it and is
decided by then as well. The slot release of a short flit cannot clear the decision of a newer flit
either, as shown under decoder output below.

A failure of ``a_decision_ready`` was reported for an earlier decoder model of ``tb_kd_link_rx``. That
model gave its statuses one per cycle in any order and did not keep the two-pass rule. We reproduced the
failure with ``link_rx_status_burst`` on a copy of the testbench whose model drops the rule again. A
two-pass status in cycle t of its first round is followed by single-pass statuses in cycles t+1 to
t+5. These go ahead of its second pass in ``kd_crc_fix``, which is left for t+6, so its term is due in
t+8. Its first beat leaves in t+4 and reaches the decision stage in t+6 with the flit still undecided,
where the assertion stopped the run. The real decoder cannot give this
pattern, because it gives at most one status in the two cycles after a two-pass status, so the second
pass is made by t+2 and the term comes by t+4. The model of ``tb_kd_link_rx`` now keeps the rule and the
RTL is unchanged. ``tb_kd_link_rx`` fails on a term that is not 2 cycles after a single-pass status or 3
to 4 cycles after a two-pass one.

Decoder output
--------------

The corrected beats leave ``kd_rs_dec`` on one port, one beat per cycle:

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``o_beat_valid``
     - a corrected beat is on the port
   * - ``o_beat``
     - the beat, or the received beat when the flit is uncorrectable
   * - ``o_beat_idx``
     - its index in the flit, 0 to 3
   * - ``o_beat_slot``
     - the flit's decoder slot, as in its status
   * - ``o_beat_last``
     - the beat ends its flit: beat 3, or beat 0 of an idle flit without an LL message

The first beat of a flit leaves 2 cycles after its status at the earliest, or 4 when its CRC term takes
two passes, and the other beats of the flit follow in the next cycles without a gap. A flit never starts
before the last beat of the flit ahead of it has left. At x16 the lanes also deliver one beat per cycle,
so a flit on the slow path holds back the flits behind it. The lag is at most the slow beat latency less
the fast one, 25 less 10 cycles in the latency budgets below, so 15 cycles. The output works the lag off
only in cycles for which the input gives it no beat to send.

To give it such cycles at x16, an idle flit without an LL message leaves as its beat 0 alone (a short
flit). The receive unit uses only the header of such a flit, which lies in beat 0. The decoder reads the
flit type and the LL bit from the header corrected with the status error list, the same way
``kd_rx_order`` and ``kd_ll_join`` read them, so a short flit is never delivered, never switches the
mode and never gives a final LL copy. The status of an uncorrectable flit has an empty error list, so the
flit leaves as received and its received header decides the beat count. A payload flit whose received
header reads idle without an LL message leaves as beat 0 alone when it is uncorrectable, and with four
beats when the decoder corrects the header. An idle flit whose received header reads as another type
leaves the other way round. The receive unit drops an uncorrectable flit either way.

An idle flit with an LL message keeps its four beats, because the final copies of such flits back to back
would overrun the copy queue of ``kd_ll_join``, which the LL port drains at most once every two cycles. A flit read at x8 is never short, because its beat 2 can hold the LL window, which the joiner needs
corrected for the final copy. An x8 flit gives the output four cycles in any case. The decoder reads the
width of the flit from its slot record.

``kd_rx_unpack`` releases the slot of a short flit three cycles after its beat reaches the decision stage,
where beat 3 would have been, which is 5 cycles after the beat leaves the decoder. The release clears the
decision of that slot in ``kd_rx_order`` and frees nothing else. It cannot come with the beat itself,
because the flit's own decision can be taken in the cycle in which its beat reaches the decision stage,
and the take would then win over the release and leave the slot decided. The release must also come
before the next flit in the same slot is taken, 16 flits later. The decoder frees its slot when it reads
the last beat, 2 cycles before the beat leaves. The next flit in that slot then needs 4 cycles for its
raw beats at x16, 2 more for its status with FEC off and 2 for its CRC term, so it is taken 6 cycles
after the short beat left at the earliest, one cycle after the release. In the cycle of the release the
beat 0 of the next flit can reach the decision stage, and that flit can be decided in the same cycle.
Both concern another slot. The next flit's beat 3 reaches the decision stage 4 cycles after the short
beat at the earliest, and the next short beat 1 cycle after it, so two releases never fall in one cycle.

Each flit gives back to the output the cycles by which its arrival outlasts its beats out:

.. list-table::
   :header-rows: 1

   * - flit
     - cycles in
     - beats out
     - cycles given back
   * - any other, x16
     - 4
     - 4
     - 0
   * - short, x16
     - 4
     - 1
     - 3
   * - every flit, x8
     - 8
     - 4
     - 4

A cycle without a beat at the input gives back one more. After a slow flit, a fast flit is therefore
back at the fast-path figure (10 cycles, 7 for a short flit) from the fourth flit of a run at x8 (the
lag of 15 cycles over 4, rounded up). At x16 it is back once five short flits (15 over 3) lie between the
slow flit and it, so a short flit is back at the latest as the sixth. Payload, control and
LL-bearing flits back to back at x16 give nothing back, so their beats keep the lag until short flits
come (see ``known_issues.rst``).
``rs_dec_directed`` sends a slow flit followed by 24 fast payload flits at x8 and at x16, then short and
payload flits alternating at x16. ``tb_rs_dec`` checks the bound for every fast flit after a slow one as
well as the two counts.

Final copy queue
----------------

``kd_ll_join`` queues the corrected beat 0 of every flit whose corrected header has LL and, at x8, the
corrected beat 2 when it holds a window. The queue has 8 entries. An entry leaves once its flit is joined,
at once when it owes no final copy and otherwise when the LL port starts the copy. We bound its occupancy
from the rates of both sides:

- Entries come with the corrected beats, two per x8 flit at most (beat 0, and beat 2 two cycles later) and
  one per x16 flit. Flits leave the decoder at least 4 cycles apart, and each leaves between its fast-path
  time and 15 cycles later (the lag above). At x8 the fast-path times of consecutive flits are 8 cycles
  apart, so the first and the last of n flits leave at least 8(n - 1) - 15 cycles apart.
- An entry can leave 3 cycles after beat 0 of its flit left the decoder. The CRC term comes at the latest 2
  cycles after that beat, because ``kd_rx_unpack`` reads the flit's decision then (``a_decision_ready``),
  and the done flag of the slot follows one cycle later. The beat 2 entry is ready at the same time.
- While raw beats arrive, the LL port starts a final copy only in the cycle of raw beat 0 or 2 at x16, or
  of any raw beat at x8, when that beat makes no tap, the lane layer shows no tap in the next cycle
  (``o_rx_tap_ahead`` of ``kd_lane_rx``, high throughout the search for flit 0), and the second beat of
  neither a speculative copy nor the previous final copy is due. The second beat of a final copy then never
  meets a tap, so no speculative copy is delayed. With no raw beats outside the search it starts in any
  cycle in which neither second beat is due. Every four cycles of one width hold a start cycle, so a ready copy starts at the
  latest in the fourth cycle it waits (``a_final_within_four`` in ``kd_ll_port``). This is the whole stall
  of the output side: at x8 with two speculative copies per slot the output is busy in every cycle, and one
  final copy starts per 4 cycles.

Take a push in cycle t, and let u be the last cycle before t in which the port could have started a copy
but no entry was ready. The queue then held only entries of a flit whose beat 0 left after u - 3, and
there is at most one such flit.
After u the port can start a copy within 4 cycles, and again within 4 cycles of each start, and an entry
is ready each time, so with W = t - u at least floor((W - 1) / 4) entries leave between u and t. The
entries pushed before t come from flits whose beat 0 left from u - 2 on:

- When t is the beat 0 of a new flit, those flits left by t - 4, so there are at most
  floor((W - 2) / 4) + 1 of them by their spacing and floor((W + 13) / 8) + 1 by the lag. Twice the
  smaller count less the entries that left peaks at 6, for W = 19 (7 with the lag of 19 cycles of the
  earlier four-stage solver).
- When t is the beat 2 of a flit, that flit adds one entry, and the counts are floor(W / 4) + 1 and
  floor((W + 15) / 8) + 1. This case peaks at 5.

So the queue holds at most 6 entries when one is pushed, and 8 entries hold the worst case with two
entries to spare. The count is largest after a flit that leaves the decoder 15 cycles late, when the flits that
queued behind it follow 4 cycles apart, each with two messages that owe final copies. At x16 the same
count gives at most two entries waiting when one is pushed, because an entry can start 3 cycles after it
is ready, after the next flit has pushed its own (Q7 in ``design_review.rst``).

The count leaves out two cases. A hidden final copy first takes a new index and puts its poison verdict
into the port's verdict queue, and starts only once that queue is empty, so it can wait longer than 4
cycles. Its message has no speculative copy, which frees 2 output cycles, but we have not shown that these
come in time. A run across a width switch mixes the two spacings, and a ready copy can then wait once for
up to 5 cycles (x16 to x8) or 7 cycles (x8 to x16, where x8 beat 3 is no start because an x16 beat 0
follows). From x8 to x16, flits that the decoder held back push two entries per 4 cycles while x16 gives
one start per 4 cycles, so a backlog built at x8 stays while every x16 flit owes a copy. A cycle model of
that case in the review of the start rule gave a peak of 7 entries where the last x8 beat is no start (6
where it is), and a smallest slot reuse margin of 26 cycles over the cases it tried, against about 3
cycles from the bounds below, so neither is shown for every case. ``a_fc_no_overflow`` of ``kd_ll_join``
checks the bound in every simulation, including these cases.

Decoder slot reuse
~~~~~~~~~~~~~~~~~~

The joiner keeps the outcome of a flit in its decoder slot until the final copy leaves the queue, and the
raw side takes slots in the order of the raw flits, so a slot is taken again 16 flits later, 64 cycles
after its flit took it at x16 and 128 cycles at x8. Its final copies must leave before that. With the last
corrected beat at most 25 cycles after the last raw beat, and beat 0 three cycles before it at both
widths, the copies are ready at most 28 cycles after the slot was taken at x16 and 32 at x8, so they have
35 and 95 cycles to leave:

- x16 alone: two entries at most wait ahead, and a copy starts within 4 cycles of being offered, so it
  leaves within 13 cycles of being ready. The margin is 22 cycles.
- x8 alone: 6 entries at most wait ahead, and the copy leaves within 29 cycles. The margin is 66 cycles.
- Across a switch from x8 to x16, or with hidden copies, the count above gives no bound, so no margin is
  shown. ``a_reuse_after_copy`` and ``a_reuse_after_retire`` of ``kd_ll_join`` check the reuse in every
  simulation (``known_issues.rst``).

Latency budgets
---------------

.. list-table:: Budgets at x16, in cycles
   :header-rows: 1

   * - path
     - budget
   * - LL input handshake to beat 0 at the PHY pins
     - 8, of which up to 4 wait for the next slot
   * - PHY pins to first LL output beat
     - 5
   * - LL total, channel delay excluded
     - 14 (specification)
   * - last beat at the receive pins to verdict, up to two errors per codeword
     - 10 (specification): lanes 3, syndromes 1, fast path 4, CRC term and verdict 2
   * - same, any correctable pattern
     - 40 (specification); internal budget 24: lanes 3, decoder 18, CRC and verdict 3, or 26 when the
       CRC term takes two passes (CRC and verdict 5)
   * - decoder, last beat in to status
     - 5 on the fast path and without FEC, 18 for any correctable pattern (14 without status arbiter
       waits)
   * - decoder, status to first beat out
     - 2, or 4 when the CRC term takes two passes
   * - decoder, last beat in to last beat out, flit not held by the flit ahead
     - 10 on the fast path (7 for a short flit), 25 for any correctable pattern: status 18, first beat 4,
       three more beats
   * - decoder throughput
     - one codeword every 2 cycles for every correctable pattern
   * - stream credit loop, ``PHY_DLY=32``, every codeword on the slow path
     - 150, which 8 KiB at 54 bytes per cycle covers

At x8 an LL message has a position every four cycles, beat 0 or the window in beat 2. Its budget is the
holding register 1, the wait for the next position up to 3, decision to the pins 5, the high half of the
beat 1, receive lanes 3 and the LL tap 1, 14 cycles in all. The first output beat needs message bytes 24
to 31, which come in the high half of the beat at x8.

The stream credit loop is counted per receive line, from the cycle the packer takes its credit to the
cycle the packer holds the credit again. ``stream_goodput`` prints each stage with its worst, mean and
budget for stream channel 0 in the one-channel window. The test fails when the worst of a stage exceeds
its budget in the table at the end of this section, or when the worst loop exceeds 150 cycles.

The loop alone does not set the goodput. The planner places a class only up to its offer, which bounds
the message by its queued words, its credit and the lines left in the flit. ``kd_pack_offer`` registers the
queue and line state of every class from the bookkeeping, and the credit is added after that register, from
the freed count of the cycle in which the planner takes the offer. A placement reaches the bookkeeping two
cycles after its pick, so for those cycles the class keeps its own offer, cut by the words it placed. Both
forms are safe with credit that arrived later, because between two placements of a class its credit only
grows. The credit is never on the pick path. To keep the shortfall small:

- The bookkeeping takes a peer credit count in the cycle it arrives.
- An offer taken from ``kd_pack_offer`` counts every credit count that arrived up to two cycles before the
  pick. A count that arrives in the cycle before the pick waits for the next pass.
- Every bound carries the words queued past it and the freed count that its credit includes. When a class
  keeps its own offer into a new pass, because it was placed in the last cycles of the pass before, its
  bound takes 16 words for every line freed since, up to the words queued. The message end follows when
  all of them fit and the bound knows the end, which it does when its words and the words past them are the
  whole message. That covers a 1,024-byte (256-word) message, whose bound is capped at 255 words.
- The offer for the message after one that ends in the flit gets the credit left after the lines that the
  rest of the ending message starts, counted exactly.
- A pass whose first bulk beat placed nothing starts again at once, so an empty pass costs one idle flit
  and not two.

On commit 1244f16 ``make synth UNIT=kd_link_tx`` gave a worst setup slack of +140.5 ps, on the input path
into the write data registers of class queue 4, which this logic does not reach. The worst endpoint of
``u_packer`` had +345.1 ps. The unit had 245,698 cells and 43,898.7 um2.

``stream_goodput`` also prints, for every pass of the one-channel window, what held the offer of channel 0
below a full flit (message end, queue, credit, a credit bound older than the credit, credit that arrived
in the cycle before the pick, line budget).

.. list-table:: Stream credit loop at ``PHY_DLY=32``, in cycles
   :header-rows: 1

   * - stage, from the previous one
     - budget
   * - credit taken at placement
     - 0
   * - beat carrying the last word of the line on the pins
     - 10 for a line that ends in the next flit: decision to the pins 5, one flit slot 4, beat 1 of
       the next flit
   * - decoder status of its flit
     - 60: last beat 3, channel 32, lane skew 4, receive lanes 3, decoder 18 (slow path 14, status
       arbiter waits 4)
   * - line written into the receive buffer RAM
     - 27: status to first beat 2, output lag behind a slow flit 15, beats 1 to 3 3,
       ``kd_rx_unpack`` to the RAM write 3, write queue 4
   * - line read from the RAM, which frees it
     - 1, with the stream output ready in every cycle
   * - freed count in the report counter
     - 1
   * - header carrying the count on the peer's pins
     - 11: report slot wait 3, a forced round robin header 4, header out of the packer to the pins 4
   * - that header passes its check at the transmitter
     - 65: last beat 3, channel 32, lane skew 4, receive lanes 3, decoder 18, CRC term 4 of a two-pass
       status (2 for one pass, 63 in all), ack and credit update 1
   * - credit back in the packer's plan state
     - 1
   * - sum of the stage budgets
     - 176, no bound on one line's loop (below)
   * - whole loop
     - 150, which 8 KiB at 54 bytes per cycle covers

The budgets come from the cycles of the design:

- The planner places the whole segment of a class in a flit at the first bulk beat of its pass, a slot
  ahead, and the charge shows in the plan state in the cycle of the slot decision. The decision reaches
  the pins 5 cycles later, so a line whose last word lies in that flit is on the pins 5 to 8 cycles after
  its charge. A line that starts in the last 15 words of a flit ends in the first segment of the next
  flit, by word 16 in beat 1. This assumes that channel 0 alone fills the flits and that every slot takes
  the plan at its decision, as in the one-channel window. With other classes on offer the rest of a line
  waits for the turn of its class, and a slot taken by a replay or a control flit adds 4 cycles.
- The lane model skews the lanes by up to 4 cycles. The deskew aligns every lane with the latest one, and
  a beat reaches the decoder 3 cycles after it is complete on the receive pins.
- A fast flit behind a slow one gets its status 5 cycles after its last beat, but its beats leave up to
  15 cycles late. The write queue of ``kd_rx_msgbuf`` holds at most four lines after a push, so a line
  waits at most 4 cycles behind the lines of earlier beats.
- ``kd_credit_report`` chooses the class from counts three cycles old, and every eighth header goes to
  the round robin. A header less than 3 cycles after a line is freed can miss it, and so can a forced
  round robin header that sees it. Both cannot happen in a row, because a round robin header starts the
  count of eight again, so a line misses one header at most. This holds while channel 0 is the only class
  with freed lines.

The stage worst cases do not all fall in one line's loop, so the sum of 176 is no bound on it. The status
and the RAM write of one line take at most 71 cycles together and not 87, because the last beat of every
flit leaves the decoder at most 25 cycles after its last beat arrives, whether the flit is slow or waits
behind a slow one. One line's loop is therefore bounded by 160 cycles, which is above the 150 cycles that
8 KiB covers. That bound needs a line that ends in the next flit, a lagging flit with a full write queue,
a forced round robin report and a two-pass status with four arbiter waits on the returning header, all in
one loop. The test has not reached it.

``make test TEST=stream_goodput`` on seeds 1 to 3 gave the following worst cases in the one-channel
window. Every stage stayed within its budget.

.. list-table:: Worst stages of the stream credit loop, seeds 1, 2 and 3
   :header-rows: 1

   * - stage
     - worst, every seed
     - budget
   * - beat on the pins
     - 10
     - 10
   * - decoder status
     - 56
     - 60
   * - line written into the receive buffer RAM
     - 19
     - 27
   * - line read, freed count, credit back at the packer
     - 1 each
     - 1 each
   * - header carrying the count on the peer's pins
     - 11
     - 11
   * - that header passes its check
     - 60
     - 65
   * - whole loop
     - 146 (mean 139.0 to 139.1)
     - 150

Bulk arbitration
----------------

The planner shares the bulk words by deficit round robin with a turn. The turn holder leads every beat
while its deficit lasts, and the other classes fill what it leaves. Every placement is charged to its
class a cycle after the pick, so the bookkeeping stays off the pick path. The turn follows these rules:

- At the first bulk beat of a flit the turn passes when the holder's deficit is used up or nothing of it
  is queued. The next class with words on offer takes the turn and gets 64 words of deficit per unit of
  weight. It is found from the offers and the turn register alone, so it leads the beat in which the
  turn passes.
- A holder that waits only for credit keeps the turn and its deficit, and leads again as soon as its
  credit returns, so a credit stall costs it none of its share. Meanwhile a fill turn moves among the
  other classes with words on offer, in the order of the turn and starting after the holder. The class
  that takes it gets its quantum and leads in the holder's place while that lasts, so the space the
  holder leaves is shared by weight. The fill turn passes at the first bulk beat of a flit, like the
  turn, and its new holder leads that beat. Until the first fill turn of a turn is given, the fill
  holder of an earlier turn leads in the holder's place and is charged for its words as a fill.
- When the turn passes after a fill turn, it goes back to the fill holder without a new quantum while
  that class has deficit left, and otherwise to the class after it. Every class thus gets one quantum
  per round, whether it uses it beside the stalled holder or in a turn of its own.
- A holder that passes with nothing queued loses the deficit it has left, so an idle class builds no
  claim. A fill holder loses its deficit in the same way when the fill turn or the turn leaves it with
  nothing on offer.
- The fills run in a rotation of their own, which only fills advance. Picks of the holder and of the fill
  holder do not move it, so the class after the leader gets no more of the space than any other class.
- The new holder leads also when the turn comes back to the old one. A turn that a lone class passed to
  itself would otherwise put every other class ahead of it, and a class that joined later would take all
  the space while the holder's deficit was never charged.
- A class with no other class on offer, and a class charged for words it placed while the holder waited
  for credit, build debt only short of one quantum, so that the next turn of each leads. Otherwise debt
  stops at 1,024 words.

The holder waits for credit when it holds the turn with words queued and none within its credit bound.
The pick records this beside its placements, and the flag travels with their charges to the deficit
update, so the debt limit adds nothing to the pick path. Without the limit, the classes that filled
beside a long stall reached the floor of 1,024 words. Each of them then led a single flit per turn until
the debt was paid off. On the RTL without the limit, ``make test TEST=link_tx_wrr_stall`` gave a holder
of weight 15 beside three classes of weight 2 0.814 of the words after the stalls, against 0.714.

The same flag selects the fill holder as the leader of the beat. The fill turn and the resume are found
from the offers and registers beside the turn pass, and neither passes while a quantum of the other is on
its way to the deficits. Before the fill turn the fills ran in their rotation while the holder waited, so
they shared the space equally whatever their weights, and ``make test TEST=link_tx_wrr_stall_fill`` gave
classes of weights 4 and 2 0.500 and 0.500 of the words during the stalls, against 0.667 and 0.333. With
it they get 0.669 and 0.331. On commit ceb217f, before the packer's own logic was split into
``kd_pack_slot`` and ``kd_pack_assembly``, ``make synth UNIT=kd_flit_packer`` gave a worst setup slack of
+168.0 ps (the LL take path of the packer) and +346.4 ps in ``kd_pack_plan`` (in ``kd_pack_offer``), the
same with and without the fill turn, which added 1,404 cells (88,155 against 86,751).

The turn passes only at a flit start, so a turn is at least one flit long, and the debt carried into the
next turn evens this out. The carry works only while the least a turn takes stays below its quantum. When
the old holder still led the beat in which the turn passed, every turn took one segment more than that. A
class of weight 1 beside a class of weight 4 then ran its debt to the floor, and ``wrr_return`` measured
0.295 of the words for it against 0.200.

A ready class waits for at most one turn of each other competing class. A fill turn takes the place of
its class's turn in that round, because the turn resumes at the fill holder. A holder that waits for credit
breaks this once: a class that filled beside it, or that the fill turn passed over while it had nothing
queued, can wait for the rest of the holder's turn and then for its next turn, which comes before the
class in the order of the turn. The bound of ``interface.rst`` carries one more turn term for such a holder
instead. A mask of the classes that took a fill quantum in the round would let the next turn skip them and
remove the second term for a class that the fill turn passed over, but not for one that filled before the
holder resumed, so it is not built. With such a mask in place, ``make test TEST=link_tx_wrr_stall_all``
still measured 41 slots for class 5 on seeds 1 and 2, the same as without it.

A turn of weight w spans at most ceil(64 w / B) + 2 slots, because every flit of the turn gives the holder
at least B words and the charges reach the turn decision up to two flits late. B follows from the flit
format (``interface.rst``). Two slots more cover the planning ahead. A turn is a whole flit at least, so a
light class beside heavy ones waits for their whole turns, and shorter messages let the fills of other
classes stretch a turn further.

Each planning variant checks the bound with ``a_service_bound``, in assertion logic only. It counts the
flits whose first bulk beat places a segment while a class has words queued and credit and no placement,
and takes B from the row with LL messages in beat 0 and, at x8, in the window, for the width and mode it
reads from the beat geometry of its passes. Idle, control and replayed flits are not counted, so the
check is looser than the bound in slots. A placement of the class in either variant restarts the count,
because both variants start each pass from the state of the plan taken, and so do a write of ``WRR`` and
a change of width or mode. S sums the classes that competed during the wait, with the weight that a
deficit left from before a write of ``WRR`` needs where that is larger, and adds the term of a holder that
waited for credit in its turn. A wait in which a class places a whole message in one segment is not
checked. ``link_tx_wrr_bound``, ``link_tx_wrr_bound_x8``, ``link_tx_wrr_bound_stall`` and
``link_tx_wrr_stall_all`` measure the waits in slots at the packer's output and check them against the
bound of their format.

The decision of a slot takes ``i_abort`` a cycle late, and its beat selects come from the slot state, so
``i_tx_en`` reaches the take enable of the class queues through one gate. This is safe because ``kd_train`` lowers
``tx_en`` in the cycle in which it raises the abort and keeps it low in the next one (asserted in
``kd_pack_slot``), so no flit can be decided in either cycle. The flit in flight is still cut by the
abort of its own cycle, and the replay controller still takes the abort in its own cycle.

Memories
--------

Every array sits behind ``kd_ram_1r1w`` or ``kd_ram_1p``. In simulation they are plain arrays. For
synthesis (``KD_ASAP7_MACROS``) arrays are tiled from the ASAP7 fake register files (1R1W 128x64, 64x64,
32x46) and fake RAMs (one port 256x256, 64x256). A read of the address written in the same cycle is
undefined in the macros, so the wrapper asserts that it never happens. For synthesis a wrapper whose write
data comes through little logic launches the macro's write address and data from registers on the falling
edge, to meet the macros' hold time, and the write lands on the same rising edge as in simulation. The
write enable always comes from the rising edge. The receive class buffers and the decoder's error list RAM
keep the rising edge for the whole port, because their write data needs the full period
(``implementation.rst``).

``kd_ram_1p`` writes when ``i_en`` and ``i_we`` are high. A read (``i_en`` high, ``i_we`` low) gives its
word in the next cycle, and the simulation model holds it until the next read. The ASAP7 fake RAM model
does not hold it: its output changes with a write and goes unknown after a cycle with ``i_en`` low.

.. list-table::
   :header-rows: 1

   * - array
     - size
     - wrapper
   * - replay buffer
     - 256 x 512 (64 flits)
     - 1R1W, sixteen 128x64 register files
   * - receive flit buffer
     - 64 x 512 (16 flits)
     - 1R1W, eight 64x64 register files
   * - stream receive buffers
     - 4 x 128 x 512
     - 1R1W, eight 128x64 register files each
   * - AXI receive buffers
     - 128, 32, 128 and 32 lines of 512 bits
     - 1R1W
   * - transmit class queues
     - 8 x 16 columns of 16 x 32
     - 1R1W, one 32x46 register file per column
