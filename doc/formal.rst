Formal proofs
=============

We prove with SymbiYosys, at small sizes, the properties that random simulation misses most easily:
ordering, nothing lost or duplicated, the ack window rule, the replay start after a NAK or a timeout, and
the retrain request after ``REPLAY_LIMIT`` replays. Each proof
has a harness ``formal/<name>/kd_fv_<name>.sv`` that instantiates one unit, models its environment and
states the properties, and a ``formal/<name>/<name>.sby`` file.

``make formal`` runs ``formal/run.sh`` in CI. It runs every ``.sby`` file in every folder of ``formal/``, so a
new proof joins the run by adding its folder. Proofs run side by side, ``FORMAL_PARALLEL`` at a time
(half the cores by default), each with at most ``FORMAL_JOBS`` tasks at once (2 by default) and its work
folders in ``build/formal/``. The runner prints one line per task with its mode, depth, result and time,
and fails unless every task reports PASS. A missing ``sby``, Yosys, ``yosys-abc``, yices or bitwuzla
fails the run, and so do a folder without a ``.sby`` file, a failed, unknown, timed-out, errored or
unparsed task, and a prove task whose log does not name a full proof. A proof still running after
``FORMAL_TIME_LIMIT`` seconds (2,400 by default) is stopped, and its unfinished tasks fail as unparsed.

Method
------

- Yosys reads the sources with ``read_slang -D FORMAL``. Its proofs take immediate assertions or a clocked
  ``assert property`` of one expression only, so every property is written twice in its harness: once in
  that form under ``ifdef FORMAL``, and once as concurrent SVA (with ``disable iff``, ``|->`` and ``|=>``)
  for Verilator. Where a property needs the previous cycle, the one-expression form reads registered copies
  kept by the harness.
- Environment rules are assumptions. In simulation the same assumptions are checked as assertions on the
  testbench stimulus.
- Yosys checks a clocked property on the values of the step before, so a task of depth ``n`` checks the
  first ``n - 1`` cycles, and a prove task needs depth 2 or more.
- Reset is asserted in the first cycle of every proof. Data registers start free.
- The queues never look at their data. The FIFO proof follows two marked values, which stand for any pair of
  entries. The queue and buffer proofs follow one probed word at a free stream position: it carries a free
  value and every other word is unconstrained. A lost, repeated or reordered word moves the probe away from
  its expected place, and because the probe position is free, the proof covers every word.
- The data path of the transmit queue and the receive buffer moves whole 32-bit words under word-wide
  selects, with no bit of the data steering anything. We therefore compare bit 0 of the probe in the proofs
  (``PROBE_W = 1``), and the ``order`` tasks map the design to single-bit cells (``techmap``), which drops
  the other 31 bits of every word from the model. The testbenches compare the full 32 bits.
- The unit proofs of ``kd_tx_msgq`` and ``kd_rx_msgbuf`` close by k-induction. Their harnesses carry
  induction invariants (``a_inv_*``) that relate the unit's own registers to the model: lines held, their
  order and word counts, where the probe sits, message ends, credits and pointer relations. They name
  internal registers, so a change to those registers needs the harness updated. A property that is true but
  no longer inductive shows as UNKNOWN with an induction trace, never as PASS.

Proofs
------

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - tasks
     - engine
     - result
   * - ``fifo``
     - ``kd_fifo``, 3-bit data, depth 3 and 4
     - ``prove_d3``, ``prove_d4``, ``cover_d4``
     - abc pdr; cover smtbmc yices
     - full proof
   * - ``ack``
     - ``kd_pkg::ack_expand`` and the ack rule, every value
     - ``prove``, ``cover``
     - smtbmc bitwuzla, depth 2
     - full proof (combinational)
   * - ``retry``
     - ``kd_retry``, full size (window 64, 10-bit sequence)
     - ``prove``, ``cover``
     - smtbmc yices, k-induction depth 6
     - full proof
   * - ``retry_timer``
     - ``kd_retry``, full size (16-bit timer, 8-bit limit)
     - ``prove``, ``cover``
     - smtbmc yices, k-induction depth 4
     - full proof
   * - ``tx_msgq``
     - ``kd_tx_msgq``, 4 lines
     - ``window``, ``messages``, ``order``, ``cover``
     - smtbmc bitwuzla, k-induction depth 2
     - full proof at this size
   * - ``rx_msgbuf``
     - ``kd_rx_line_plan`` and ``kd_rx_msgbuf``, class 4, 4 RAM lines, write queue 6
     - ``control``, ``order``, ``cover``
     - smtbmc bitwuzla, k-induction depth 3
     - full proof at this size
   * - ``axi_otab``
     - ``kd_axi_otab``, 4 entries, 2 IDs, read table (2-bit length) and write table (1-bit length)
     - ``prove_rd``, ``prove_wr``, ``cover_wr``
     - abc pdr; cover smtbmc yices
     - full proof at this size

   * - ``ll_join``
     - ``kd_ll_join``, 16 slots, at most four final copies queued between resets; x16 only in ``bmc`` and
       ``cover``, x16 and x8 with message numbers 0 to 3 in ``bmc_x8`` and ``cover_x8``
     - ``bmc``, ``bmc_x8``, ``cover``, ``cover_x8``
     - smtbmc yices, depth 13; ``bmc_x8`` abc bmc3, depth 13
     - bounded: no failure in the first 12 cycles

Cover tasks reach each listed cover point (depth 2 to 16), so that no proof holds only because its
assumptions exclude every run.

FIFO
~~~~

The environment obeys ``o_full`` and ``o_empty``, pushes marked value A at most once and marked value B at
most once and only after A, and may flush at any time. The harness counts occupancy and, for each marked
value, the entries ahead of it.

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - ``a_count``, ``a_full``, ``a_empty``, ``a_bound``
     - ``o_count`` equals the occupancy, ``o_full`` and ``o_empty`` follow it, and it never exceeds DEPTH
   * - ``a_head_a``, ``a_head_b``
     - a marked value with nothing ahead of it is at the output
   * - ``a_out_a_once``, ``a_out_b_once``
     - a marked value leaves only from the head position, so it is neither lost, repeated nor invented
   * - ``a_order``
     - B never leaves while A is still inside

Depth 3 exercises the pointer wrap of a depth that is not a power of two, depth 4 the natural wrap.

Ack expansion and validity
~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness takes ``last_acked``, a window span of 0 to 64, a true ack inside the window and any received
7-bit field, all free, and evaluates the rule of ``interface.rst`` on 10-bit values.

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - ``a_true_expands``
     - the low 7 bits of every ack in the window expand to that ack
   * - ``a_true_accepted``
     - the rule accepts it
   * - ``a_nak_oldest_accepted``
     - a NAK naming ``last_acked`` is accepted
   * - ``a_field_rule``
     - a field is accepted exactly when ``(field - last_acked) mod 128`` is at most the span, so a window of
       s flits admits s + 1 of the 128 values (65 when full)
   * - ``a_field_accepted_in_window``, ``a_field_rejected_never_sent``
     - an accepted field expands into the window, and a rejected one matches no ack in it

The rule as ``kd_retry`` computes it is proved in the retry proof.

Retry controller
~~~~~~~~~~~~~~~~

The packer contract is assumed: a new flit only while ``o_hold_new`` is low, a replayed flit only while
``o_rp_valid`` is high, one flit per slot, and none in the cycle of ``i_abort``. Peer headers, ``i_tx_en``,
``i_init``, ``i_abort``, the replay timeout and the replay limit are free, so stray and stale acks are
included. The unit acts on a header one cycle after it arrives, and the harness evaluates the ack rule on
the ports in that cycle.

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - ``a_window``
     - ``newest_sent - last_acked`` never exceeds 64
   * - ``a_seq_order``
     - new flits take consecutive sequence numbers modulo 1024 from 0 after reset or ``i_init``
   * - ``a_hold_full``, ``a_hold_replay``
     - new flits are held with a full window and during a replay
   * - ``a_replay_in_window``
     - the replay pointer always names an unacked flit
   * - ``a_ack_update``, ``a_bad_ack``
     - ``last_acked`` moves to the expanded ack exactly when the rule accepts it; ``o_evt_bad_ack`` pulses
       exactly for the others
   * - ``a_nak_replay``, ``a_nak_all_acked``
     - a valid NAK replays from the flit after its ack, also during a replay, and one that acks everything
       starts none
   * - ``a_replay_from_oldest``, ``a_abort_replay``
     - every replay start (NAK or timeout) and every retrain resumes from the flit after ``last_acked``
   * - ``a_replay_step``, ``a_no_spurious_replay``
     - a replay resends in order, skips only flits that an ack has passed, ends only after the newest flit
       or when all are acked, and no replay starts without a NAK, timeout or retrain

Left out: the replay timer count and the retrain request, which the next proof covers, and the replay data
RAM, whose inputs are tied off. A full
window and the sequence wrap take more than 64 and 1,024 cycles, beyond a cover task, so the testbench
counts them instead.

Replay timer and retrain request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The environment is that of the retry proof, with ``i_replay_timeout`` and ``i_replay_limit`` free in every
cycle. The harness counts quiet cycles: the count restarts in a cycle in which the ack advances, a replay
starts, no flit is unacked, ``i_tx_en`` is low, or ``i_abort`` or ``i_init`` is high, and otherwise grows
by one up to 65,535. A timeout is due in a cycle in which flits are unacked, ``i_tx_en`` is high, the ack
does not advance and the count has reached ``REPLAY_TIMEOUT``. A second count holds the replay starts
since the ack last advanced or since the last retrain request.

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - ``a_timeout_from_oldest``
     - a due timeout starts a replay from the flit after ``last_acked`` in the next cycle, also while a
       replay runs
   * - ``a_replay_only_when_due``
     - ``o_evt_replay`` pulses only after a due timeout or a valid NAK that does not ack everything
   * - ``a_retrain_after_limit``
     - ``o_retrain_req`` pulses exactly after the replay start that brings the count to ``REPLAY_LIMIT``
       without the ack advancing in that cycle, and the count then starts again
   * - ``a_inv_timer``, ``a_inv_stalls``, ``a_inv_header``, ``a_inv_window``
     - induction invariants: the unit's timer and replay count equal the two counts, its header registers
       equal the harness copies, and the window never exceeds 64

The spec model fixes three points the specification leaves open, all as the unit does them: a replay
start (NAK or timeout) restarts the timer, the timer stands still at zero while ``i_tx_en`` is low, and
``REPLAY_LIMIT`` values 0 and 1 both request a retrain at every replay. A NAK whose ack advances starts a
replay without counting toward the limit. Cover points reach a timeout during a replay, a timeout after
an ack has advanced, a retrain request after two timeouts and one after a NAK.

Transmit class queue
~~~~~~~~~~~~~~~~~~~~

The harness follows the window timing of ``kd_tx_msgq``: the window in a cycle starts after the takes up to
two cycles back and shows lines pushed up to three cycles back. The line source sends full lines except the
last of a message and marks SOM and EOM in message order. A take uses only words that the next window
shows. The take count is free while the take enable is low, and the model then takes nothing. ``i_link_down`` is free. While it is high the line source and the takes are unconstrained, and the
model starts a new stream at word 0 and message 0, so every property also covers the first messages after a
link-down. The induction invariants read the probe's row of each column RAM through the wrapper's
simulation array, and the column's read register when the probe lies in the next window.

.. list-table::
   :header-rows: 1

   * - property
     - task
     - meaning
   * - ``a_window_order``
     - ``order``
     - the probe appears in the window at its stream position
   * - ``a_window_bound``, ``a_window_progress``
     - ``window``
     - ``avail`` never exceeds 16 or the words pushed and not taken, and is not 0 while such words exist
   * - ``a_window_eom``
     - ``window``
     - ``eom`` and ``eom_word`` mark the first message end in the window, and ``eom_bytes`` carries the
       byte count of that message's last word
   * - ``a_descriptors``
     - ``messages``
     - ``o_msg_head``, and words, end and bytes of every live message named by ``i_plan_msg``, match the
       model

Left out: sizes above 4 lines (the design uses 16).

Receive class buffer
~~~~~~~~~~~~~~~~~~~~

The fragment source follows the packer rules of ``interface.rst``: fragments only in delivered beats, at
most two of the class per beat and at most 16 words per beat, SOM only between messages, line offsets
continuing the message, at most four lines closed per class and flit (the harness counts beats in fours),
and a line started only against credit for the buffer's 4 lines. Fragments of other classes reach the plan
without their valid bit. The harness drives the line plan and registers the fragment data into the buffer,
as ``kd_rx_unpack`` does, so the buffer applies each plan with the data of its own beat.

The buffer applies a beat one cycle after the plan takes it. The invariants therefore compare the
buffer's open line and the lines it holds with copies of the model registered one beat back, and the
plan's offset and start flag with the model as it stands. The lines of the beat in the plan register are
not listed in the invariants, so the induction needs depth 3: the plan register at the second step follows
from the constrained inputs of the first.

.. list-table::
   :header-rows: 1

   * - property
     - task
     - meaning
   * - ``a_line_order``
     - ``order``
     - the probe leaves in the right line at its stream position, with SOM exactly on a message's first
       word, EOM exactly on its last, the byte count of the last word, and full lines otherwise
   * - ``a_line_progress``
     - ``control``
     - a completed line is offered within 3 cycles while nothing else is offered
   * - ``a_freed_count``
     - both
     - ``o_freed_count`` counts the lines taken, modulo 256
   * - ``a_offset``
     - both
     - the plan's line offset of each fragment, which rotates its data, is the one the sender placed it at

Left out: the write-queue bound. With credit for 4 lines the write queue never holds more than 4, so the
four-lines-per-flit rule that keeps its backlog at five for 128 lines is not exercised here.

AXI outstanding table
~~~~~~~~~~~~~~~~~~~~~

The harness shadows every entry the table hands out with its ID, length, beat count and W state, and keeps
an age matrix of the live entries, so the oldest live entry of each ID is known. The environment follows
the subordinate port: an allocation only while ``o_full`` is low, last W beats in allocation order and
only for allocated entries, and a response beat only for an answerable entry (the oldest of its ID, and
for the write table one whose last W beat has passed), named by its ID as from the link or by its entry
as from the SLVERR generator, with ``i_beat_last`` set exactly on the entry's last beat. Write entries
have length 0, as the subordinate allocates them. The generator may name one answerable entry as its
skip entry (``i_pick_skip``), which the pick must treat as already answered. The properties read the
table's entry state and the entry a beat is charged to.

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - ``a_alloc_free``
     - an allocation never hands out a live entry, so nothing is duplicated
   * - ``a_order``
     - a response named by its ID goes to the oldest live entry of that ID, so responses follow issue
       order per ID
   * - ``a_state``
     - the live entries, their IDs and their W state match the model, so nothing is lost or altered
   * - ``a_count``, ``a_busy``
     - ``o_count``, ``o_empty``, ``o_full`` and ``o_check_busy`` follow the model
   * - ``a_pick``, ``a_pick_progress``
     - the generator is offered only entries that are answerable once the skip entry has left, and one
       whenever any exists, so every entry left at a link-down is answered and the next one is ready with
       the last beat of the current one
   * - ``a_query``
     - the ID and last-beat flag of a live entry match the model

Cover points reach a full table with both IDs and an entry waiting behind another of its ID, a by-ID pop
while full, an allocation of an ID in the cycle its only entry leaves, and a pick of the entry behind the
skip entry in its ID's list. Left out: sizes above 4 entries
and 2 IDs (the design uses 32 and 64), and lengths above 3 beats. The full-size table runs in
``bridge_axi``.

LL joiner
~~~~~~~~~

The harness models the raw beat stream, the LL port and the decoder from the rules of ``interface.rst`` and
``link.rst``, not from the joiner. Raw beats come in order, and after an abort the next flit starts at beat
0. The LL port emits a copy on a raw beat 0 with the LL bit unless the abort comes with it, and an abort
before the flit's last beat cuts the copy, which the LL port answers itself. The decoder keeps a beat that
comes with the abort only when it completes its flit, gives complete flits consecutive slots, and gives each
one status, one CRC term and one corrected beat 0, in any order between flits but in that order within one.
Statuses and terms name free slots; the harness takes only those the decoder could give. A term is
announced with its slot one cycle before it comes, as ``kd_crc_fix`` does, and only for a slot whose status
is in. The raw CRC follows one cycle after the last beat. The CRC words and the correction term stand on one bit each, because the
joiner compares them whole. Every raw header is a payload header with a free message number, and a status
can correct the number through error entries at positions 6 and 7. The harness keeps its own record of
the rule as a list of the numbers delivered since link-up or since the window last restarted, with the
highest one, rather than a map. Link-up and link-down come at any cycle. Copies owed a verdict in a
link-down cycle are stale, as the LL port marks them. A flit that is complete and not yet joined at a
link-up, or still open on the raw side then, belongs to the previous link, and the harness refuses its
join as it refuses a repeat.

With the parameter ``X8`` set, the solver also chooses for every flit at its beat 0 whether it is read at
x8, and its type (idle, payload, control or 3). Raw beat 2 then carries words 32 and 33, a window header or
a word that differs from it in bit 0, and a descriptor with a free tag and number. The LL port model emits
a window copy on raw beat 2 of an x8 flit whose type is not payload when word 32 is a window header, and an
abort before the last beat cuts both open copies. The status can correct bit 0 of word 32, bytes 134 and
135 of the window number and one more byte of the window, so a window can appear or vanish by correction.
The decoder gives the corrected beat 2 of an x8 flit after its beat 0, and the harness checks the window
number after the beat 0 number, against the list that check left, as ``interface.rst`` states. Each x8
flit can then owe two verdicts, on both lanes in one cycle, and two final copies, beat 0 first.

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - ``a_verdict_owed``, ``a_verdict_tag``
     - a verdict names a copy that was emitted, was not cut and has had no verdict, with its tag
   * - ``a_verdict_at_join``, ``a_verdict_only_at_join``
     - a joined flit with an emitted copy gives that copy its verdict in the cycle of the join, and no
       other event gives one
   * - ``a_verdict2_owed``, ``a_verdict2_tag``, ``a_verdict2_at_join``, ``a_verdict2_only_at_join``
     - the same for the window copy, on the second verdict lane
   * - ``a_final_owed``, ``a_final_hidden``, ``a_final_tag``, ``a_final_index``
     - a final copy leaves only for a message whose position holds it after correction (the corrected
       header with LL, or at x8 a window), whose flit passed its CRC, which a correction touched and which
       is not a repeat, once, in queue order, with the corrected tag, with the index of its speculative
       copy (``bmc_x8`` only, for flits at both widths), and hidden exactly when no copy was emitted for it
   * - ``a_repeat_aborted``, ``a_repeat2_aborted``
     - a joined copy is aborted exactly when its flit passes and either its corrected position holds a
       message whose corrected number is in the window, or the flit belongs to the previous link. The
       window copy is checked against the window that the beat 0 message left
   * - ``a_model_room``
     - the harness's list of delivered numbers never overflows (four entries in ``bmc``, six in
       ``bmc_x8``)
   * - ``a_drained_no_stale``
     - no verdict for a stale copy while ``o_drained`` is high, so the LL port's sweep never gives a
       second one

Together they give one verdict per emitted copy that is not cut, none for a cut copy, and one final copy per
hidden message. The proof is bounded: 13 steps cover about three flits, with cuts, an abort on a last beat
and verdicts out of flit order. Cover points reach a repeat, a repeat found only through a corrected
number, a new number inside the window behind the highest, a restart by a number 32 or more behind, and a
passing join of a flit of the previous link (``c_old_link_join``). The points of ``cover_x8`` reach a cut
window copy, verdicts on both lanes in one cycle, a window repeat, a window message that repeats the
beat 0 message of its own flit, a window repeat found only through a corrected number, and a final copy of
a window message, emitted and hidden.
Each step beyond 12 took several minutes more than the one before, so depth 16 did not finish within the
task's 30-minute limit, and three flits do not reach the wrap of 16-bit numbers except through free
values. That every flit is joined in the end is the decoder's and the term unit's
job, checked by their testbenches, so it is not proved here. Left out: slot reuse after 16 flits, and the
event outputs.

The ``bmc`` and ``cover`` tasks set ``X8`` to 0, so every flit is read at x16 with a payload header, as
before the window was added. The x8 tasks restrict the message numbers to 0 to 3 and the corrections of a
number to its low two bits. With free numbers, step 11 of the bounded check alone ran for more than five
minutes with abc bmc3 and with smtbmc bitwuzla, and the check at depth 12 was stopped. The x8 tasks still
allow repeats, new numbers behind the highest and numbers ahead of it, but no restart of the window and no
wrap of the 16-bit numbers. The joiner checks both positions with the same two
functions (``window_holds`` and ``window_deliver``), which ``bmc`` checks with free numbers for beat 0.
The window beyond these numbers is also checked by the scoreboard of the top-level tests at x8
(``ll_cut_x8``, ``ll_in_replayed_flit_x8``, ``retrain_ll_abort_x8``, ``retrain_replay_ll_x8``) and by the
concurrent assertions of ``kd_ll_join`` and ``kd_ll_port``.

We planted two faults in copies of ``kd_ll_join`` and saw ``bmc_x8`` fail on each: the window check
reading the window as it stood before the beat 0 check of the same flit (``a_repeat2_aborted`` at depth
10), and a window final copy wanted when beat 0 was corrected rather than the window (``a_final_owed`` and
``a_final_hidden`` at depth 12).

Run times
---------

We measured these times during development on an 8-core machine shared with other jobs, with some tasks of
one proof running side by side.

.. list-table::
   :header-rows: 1

   * - task
     - seconds
   * - fifo ``prove_d3``, ``prove_d4``, ``cover_d4``
     - 6, 20, 1
   * - ack ``prove``, ``cover``
     - 1, 1
   * - retry ``prove``, ``cover``
     - 7, 4
   * - retry_timer ``prove``, ``cover``
     - 3, 3
   * - tx_msgq ``window``, ``messages``, ``order``, ``cover``
     - 97, 251, 354, 359
   * - rx_msgbuf ``control``, ``order``, ``cover``
     - 66, 407, 411
   * - axi_otab ``prove_rd``, ``prove_wr``, ``cover_wr``
     - 399, 702, 1
   * - ll_join ``bmc``, ``bmc_x8``, ``cover``, ``cover_x8``
     - 1,113, 315, 113, 173

The ``bmc_x8``, ``cover`` and ``cover_x8`` times of ``ll_join`` were measured with ``formal/run.sh ll_join``
and ``FORMAL_JOBS=2`` at a load average of 18 to 22. In that run ``bmc`` still checked ``a_final_index``
and reached the 30-minute limit, so the property moved to ``bmc_x8``, which reads flits at both widths. The
``bmc`` task as it stands took 1,113 seconds, run alone with ``sby`` at a load average of 20 to 29, and the
``bmc`` task of the harness before the x8 tasks took 1,321 seconds at about the same load on the same RTL.
Earlier, before the x8 tasks, the proof was measured with ``FORMAL_JOBS=1`` at a load average of about 30,
with the refusal of flits of the previous link in the joiner and the harness: 905 and 945 seconds, with
237 seconds of processor time for the bounded task and 251 for the whole run. A second run of the same
proof took 241 and 252 seconds at a load average of 20 to 27, with the same processor time.
Before that refusal, with ``FORMAL_JOBS=2`` at about the same load, they took 1,311 and 71 seconds (351
seconds of processor time for the bounded task), and with the earlier per-sequence marks 587 and 32 seconds
at a load average of 11 to 13.

The ``rx_msgbuf`` times are those of the buffer with the line plan, from ``formal/run.sh rx_msgbuf`` with
``FORMAL_JOBS=1`` at a load average of 12 to 14. The ``order`` and ``cover`` tasks used 197 and 200
seconds of processor time. On the buffer that assembled its own lines, whose output stage is the RAM read
register alone, the times were 13, 584 and 18 seconds with ``FORMAL_JOBS=2`` at a load average of about
30, and ``order`` used 300 seconds of processor time. An earlier run with ``FORMAL_JOBS=1``
at a load average of 20 to 24 took 151, 1,297 and 1,305 seconds, with 414 seconds of processor time for
``order``, so its time depends strongly on the load. The ``order`` task is far above the two minutes we
aim at per proof. The other solvers of the flow did not do better on it: with ``smtbmc yices`` the
induction step had not finished after 10 minutes, and ``abc pdr`` had no result after 15 minutes, so both
runs were stopped. With the earlier two-line output FIFO the table gave 7, 180 and 10 seconds, at a load
that was not recorded. The two
``axi_otab`` prove tasks took 399 and 702 seconds side by side at a load average of 9 to 15 after the
skip input was added (311 and 561 before it, at a load average of 25 to 35), and the read task alone 53
seconds before it. With ``FORMAL_JOBS=1`` the ``cover_wr`` engine waited for ``prove_wr`` and then took
about a second. A whole ``make formal`` without ``axi_otab`` took 5 minutes 42 seconds while the
load average of the machine fell from 17 to 3, and 18 minutes at a load average of 20 to 35, so the times
grow with load. Every task has a time limit of 30 minutes (``timeout`` in its ``.sby`` file), and a task
that reaches it fails. The ``tx_msgq`` times are those of the queue with its separate take enable, from
``formal/run.sh tx_msgq`` with its four tasks side by side at a load average of 20 to 24. Before the take
enable they were 137, 177, 193 and 147 seconds at a load average of about 30, and at a load average of 45
the ``window`` and ``messages`` tasks took 464 and 415 seconds, while ``order`` and ``cover`` reached the
30-minute limit and failed that run.

With the parallel runner (``make formal FORMAL_JOBS=1 FORMAL_PARALLEL=2``) at a load average of 30 to 38,
with memory nearly exhausted by other builds, ``ack``, ``fifo`` and ``retry`` passed every task within 30
minutes, and the tasks of ``rx_msgbuf`` and ``tx_msgq`` had not finished after 30 minutes. We have no time
for a whole ``make formal`` on an unloaded machine with the parallel runner.

Failures
--------

A failing task names its property and leaves a trace in ``build/formal/<proof>_<task>/engine_0/``. Two tool
limits apply. In the bit-level ``order`` tasks the trace writer stops with an error after the failed
property is named, so the task ends as ERROR. In ``fifo`` at depth 3 the same happens when ``abc pdr``
finds a counterexample, because the FIFO reads an address beyond its three entries. Both still fail the
run.

We applied one-line faults to copies of the units and saw each proof fail: the FIFO count that never
decrements, a 6-bit ack expansion, a NAK replay from its own ack, ``<`` in place of ``<=`` in the ack check,
a window word taken one position off and a lost message end in ``kd_tx_msgq``, a write queue that waits
for a second line and a wrong byte count in a wrapped line in ``kd_rx_msgbuf`` (on the buffer that
assembled its own lines, with no recorded rerun on the line plan), in ``kd_axi_otab`` an
allocation that ignores the same-cycle pop of its ID's only entry and a response by ID charged to the
newest entry of its ID (``prove_rd``; a bounded run of the second names ``a_order`` first), and in
``kd_retry`` a timer compare of ``>`` in place of ``>=``, a retrain one replay late, and a timer that a
replay start does not restart. The three ``kd_retry`` faults end in a failed induction step (UNKNOWN),
which fails the run.

Mutant proofs
-------------

``make mutants`` runs two further SymbiYosys proofs, kept in ``dv/mutants/proofs/``, that show mutant 21
equivalent at the ``kd_rs_dec`` boundary. ``verification.rst`` describes how the mutant runner writes the
mutated copy and runs them. Mutant 21 lets a BM stage (``kd_rs_bm_stage``) load its state whenever the tag
in its input mux is active, where the design loads it only when the stage takes a codeword with errors.

Both harnesses are miters of two copies driven by the same inputs. Every register of the two copies is
equal in the first cycle, as in one chip with or without the fault. Reset and every input are free, and
``i_valid`` may come in back-to-back cycles.

- ``rs_bm_21`` compares two chains of three ``kd_rs_bm_stage``, one of them built from the mutated copy.
  Each chain is connected as in ``kd_rs_bm``, with two iterations per cycle in stage 0 and three in stages
  1 and 2, ``T4_TAP`` set in stage 1 and ``BYPASS`` in stage 2, and both start from
  the same free state, of which the initial state of ``kd_rs_bm`` is one case. It proves that the valid and
  tag of the last stage are always equal, and that its state is equal whenever it is valid with an active
  tag. ``kd_rs_bm`` forms ``o_lambda``, ``o_omega``, ``o_len`` and ``o_len_ok`` from that state and tag
  alone, so they are equal too. Its induction invariants state that each stage holds the same valid,
  second-cycle and tag registers in both copies, and the same state while it holds an active codeword.
- ``rs_solve_21`` compares two chains of ``kd_rs_chien`` and ``kd_rs_forney``. They receive the same valid
  and tag, and the second chain receives other free coefficients, length and ``len_ok`` whenever the input
  is not valid or its tag is inactive. It proves that the Forney outputs (valid, tag, uncorrectable flag and
  error list) are always equal. The invariants equate every register of the two chains, except the length
  and ``len_ok`` of each Chien stage, which are equal only while that stage holds an active tag.

The proofs combine at the decoder as follows. Nothing ahead of the solver depends on its outputs, and the
outputs go to ``kd_rs_chien`` alone, with the tag activity cleared for flits that the fast path has already
solved. A codeword that is valid and active at the Chien input is therefore valid and active at the solver
output, where ``rs_bm_21`` makes the result equal. ``rs_solve_21`` then makes every Forney output equal, and
the logic after Forney is the same in both decoders. We read this step from ``kd_rs_dec.sv``; it is not
machine-checked. Neither is the step from the chain of the harness to ``kd_rs_bm``, whose connections and
output logic we read from ``kd_rs_bm.sv``.

The solver does not show two copies of the BM iteration, or of the 64-position Chien evaluation, equal
under a condition in reasonable time. Each harness therefore assumes that these functions are the same in
both copies, so that equal operands give equal results. The operands are the stage source and its ``t8``
bit in ``kd_rs_bm_stage``, and the coefficients and the tag activity in the Chien evaluation. The ``function``
task of each proof checks that assumption. It holds every register of the two copies equal in every cycle,
so that every operand value can occur, and asserts equal results. The ``equal`` tasks are k-induction of
depth 2, and the ``function`` tasks are bounded checks of depth 2.

.. list-table::
   :header-rows: 1

   * - proof
     - tasks
     - engine
     - seconds
   * - ``rs_bm_21``
     - ``equal``, ``function``
     - smtbmc bitwuzla
     - 147, 23
   * - ``rs_solve_21``
     - ``equal``, ``function``
     - smtbmc bitwuzla
     - 269, 75

The times in the table are from the chain of four stages of two iterations and the Chien and Forney stages with
their earlier registers. The proofs passed again on the three-stage chain with ``scripts/mutants.py prove
21``, and their times on it are not recorded here.

We took these times from ``scripts/mutants.py prove 21`` with both ``.sby`` files and ``--jobs 1``, which
ran the four tasks one after another in about 9 minutes, at a load average of about 14 from other jobs.
``make mutants`` runs the same command with two tasks at a time. Run that way, by ``scripts/mutants.py run
--unit kd_rs_dec`` on the same RTL, the tasks took 217, 35, 368 and 92 seconds at a load average of about
16. When ``kd_rs_bm`` was still one module, its harness took 178 and 27 seconds in the same kind of run.
The proofs have no simulation twin, because they compare the design with a planted fault.

We checked that each proof can fail. With the mutated line replaced by a stage that loads only on its first
cycle (``i_valid && src_tag.active``), ``rs_bm_21`` fails its induction on the state of stage 2. With the
stage function of the mutated copy reduced to one iteration in stages 0 and 1, its ``function`` task fails
with a trace at step 1. Both checks were run on the chains of ``kd_rs_bm_stage``. With the second chain
given other coefficients also for active codewords of the 8-parity mode, ``rs_solve_21`` fails its
induction on the Chien registers. A failed induction ends as UNKNOWN, which fails the row.

Simulation
----------

Each harness also runs under Verilator in its own testbench in ``dv/unit/formal/``, with random stimulus
that obeys the assumptions, the concurrent form of every property and assumption, and the unit's own
assertions. Each testbench prints ``RESULT`` lines with counts of the corners it reached and fails when one
was never reached.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and extra checks
   * - ``formal_fifo``
     - 400 runs from reset with new marked values, random push, pop and flush
   * - ``formal_ack``
     - every field against every span from 0 to 64, on 48 values of ``last_acked`` including the wrap
   * - ``formal_retry``
     - 150,000 cycles of packer slots and peer headers with flowing, starved and NAK phases, stray fields,
       retrains and link-ups; a full window across the wrap and a NAK of its oldest flit must occur
   * - ``formal_retry_timer``
     - 100,000 cycles with timeouts of 0 to 40 cycles, limits of 0 to 6 and register writes while the timer
       runs; a timeout during a replay, one at timeout 0, a stopped timer, and retrain requests after a
       timeout and after a NAK must occur
   * - ``formal_tx_msgq``
     - 60 runs of random messages and takes, a third of the cycles with a random count and the take enable
       low; every taken word is checked against its label. Every other run
       takes the link down for 1 to 4 cycles, with stray takes, in a message whose start has been taken,
       and checks that the queue is empty afterwards and that the next stream starts on a message boundary
   * - ``formal_rx_msgbuf``
     - 40 runs of packer-like fragments under credit, with link-ups; every word and message bound of every
       line is checked
   * - ``formal_axi_otab``
     - 300 runs of a read and a write table at the proof size with random allocations, last W beats and
       responses by ID and by entry; the corners of the cover points must occur
   * - ``formal_ll_join``
     - 1,500 runs of 60 cycles from reset with random beats, aborts, statuses, terms and corrected beats,
       and message numbers near one another, far apart and across the wrap; cut copies, aborts on a last
       beat, hidden final copies, stale verdicts, repeats, repeats through a corrected number, new numbers
       behind the highest, window restarts and passing joins of flits of the previous link must occur.
       The harness runs with ``X8`` set and free numbers, half the flits at x8, and the window cases of
       ``cover_x8`` must occur too
