Formal proofs
=============

We prove with SymbiYosys, at small sizes, the properties that random simulation misses most easily:
ordering, nothing lost or duplicated, the ack window rule, and the replay start after a NAK. Each proof
has a harness ``formal/<name>/kd_fv_<name>.sv`` that instantiates one unit, models its environment and
states the properties, and a ``formal/<name>/<name>.sby`` file. ``make formal`` runs ``formal/run.sh``,
which runs the proofs one after another, each with at most ``FORMAL_JOBS`` solver processes (2 by default)
and its work folders in ``build/formal/``. It prints one line per task and fails unless every task reports
PASS. A missing ``sby``, Yosys, ``yosys-abc``, yices or bitwuzla fails the run, and so do a failed,
unknown, timed-out, errored or unparsed task and a prove task whose log does not name a full proof.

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
   * - ``tx_msgq``
     - ``kd_tx_msgq``, 4 lines
     - ``window``, ``messages``, ``order``, ``cover``
     - smtbmc bitwuzla, k-induction depth 2
     - full proof at this size
   * - ``rx_msgbuf``
     - ``kd_rx_msgbuf``, class 4, 4 RAM lines, write queue 6
     - ``control``, ``order``, ``cover``
     - smtbmc bitwuzla, k-induction depth 2
     - full proof at this size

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

Left out: the replay timer count (that a timeout comes exactly after ``REPLAY_TIMEOUT`` quiet cycles) and the
retrain request after ``REPLAY_LIMIT`` replays, and the replay data RAM, whose inputs are tied off. A full
window and the sequence wrap take more than 64 and 1,024 cycles, beyond a cover task, so the testbench
counts them instead.

Transmit class queue
~~~~~~~~~~~~~~~~~~~~

The harness follows the window timing of ``kd_tx_msgq``: the window in a cycle starts after the takes up to
two cycles back and shows lines pushed up to three cycles back. The line source sends full lines except the
last of a message and marks SOM and EOM in message order. A take uses only words that the next window
shows. ``i_link_down`` is free. While it is high the line source and the takes are unconstrained, and the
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
and a line started only against credit for the buffer's 4 lines. Fragments of other classes are free.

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

Left out: the write-queue bound. With credit for 4 lines the write queue never holds more than 4, so the
four-lines-per-flit rule that keeps its backlog at five for 128 lines is not exercised here.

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
   * - tx_msgq ``window``, ``messages``, ``order``, ``cover``
     - 137, 177, 193, 147
   * - rx_msgbuf ``control``, ``order``, ``cover``
     - 7, 180, 10

The receive ``order`` task takes about three minutes, above the two minutes we aim at per proof. A whole
``make formal`` took 5 minutes 42 seconds while the load average of the machine fell from 17 to 3, and
18 minutes at a load average of 20 to 35, so the times grow with load. Every task has a time limit of 30
minutes (``timeout`` in its ``.sby`` file), and a task that reaches it fails. The ``tx_msgq`` times are
those of the queue with its column RAMs at a load average of about 30. At a load average of 45 its
``window`` and ``messages`` tasks took 464 and 415 seconds, and ``order`` and ``cover`` reached the
30-minute limit and failed that run.

Failures
--------

A failing task names its property and leaves a trace in ``build/formal/<proof>_<task>/engine_0/``. Two tool
limits apply. In the bit-level ``order`` tasks the trace writer stops with an error after the failed
property is named, so the task ends as ERROR. In ``fifo`` at depth 3 the same happens when ``abc pdr``
finds a counterexample, because the FIFO reads an address beyond its three entries. Both still fail the
run.

We applied one-line faults to copies of the units and saw each proof fail: the FIFO count that never
decrements, a 6-bit ack expansion, a NAK replay from its own ack, ``<`` in place of ``<=`` in the ack check,
a window word taken one position off and a lost message end in ``kd_tx_msgq``, and a write queue that waits
for a second line and a wrong byte count in a wrapped line in ``kd_rx_msgbuf``.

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
   * - ``formal_tx_msgq``
     - 60 runs of random messages and takes; every taken word is checked against its label. Every other run
       takes the link down for 1 to 4 cycles, with stray takes, in a message whose start has been taken,
       and checks that the queue is empty afterwards and that the next stream starts on a message boundary
   * - ``formal_rx_msgbuf``
     - 40 runs of packer-like fragments under credit, with link-ups; every word and message bound of every
       line is checked
