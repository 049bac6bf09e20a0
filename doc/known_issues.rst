Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by
reasoning or by a probe. Each line gives the reason. A failing test stays in ``dv/tests.list`` and is named
in ``dv/known_failures.list``, so it runs in every ``make test`` and its failure is reported without failing
CI. The same list names the coverage target (``coverage``) while it is missed and each surviving mutant
(``mutant_<id>``). Figures are from ``make test`` on seed 1 unless a line says otherwise.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - Service bound of 8 slots
     - A ready class is placed within 2 + S slots (``interface.rst``), not within 8. ``link_tx_wrr_bound``
       measures 24 slots for class 0 joining class 1 at weight 15, 15 with eight classes at the reset
       weights, 47 with ``0x111111f1`` and 132 for class 0 beside seven classes of weight 15. A turn lasts
       at least one flit and up to a quantum of 64 words per unit of weight, so 8 slots needs a short
       capped segment for a class that has waited, placed at the start of a flit ahead of the holder. That
       is not built. With ``0x111111f1`` class 1 often waits for its 32 receive lines of credit, and the
       other classes then take fill turns of a quantum each, so a class that joins waits for the fill
       turns of the others (48 slots allowed, the smallest margin of the bound tests). Before the fill turn they took one segment each in
       rotation, and the same case measured 30 slots.
   * - LL message accepted just before a retrain
     - A message accepted before the abort of a retrain and not yet placed waits in the holding register
       for the first LL position after the retrain (``interface.rst``), so its latency is that of the
       retrain: about 270 to 290 cycles in the top-level tests, and up to the retrain limit of 16,384
       cycles. It misses the 14-cycle LL latency. An abort by lost alignment or by the peer cannot be
       foreseen, so only a flush at the abort, counted in ``CNT_LL_FLUSH``, would keep the limit for every
       delivered message, at the cost of losing the message. ``retrain_ll_offer`` checks that the message
       is delivered once. ``retrain_peer_align`` fails on it: with PHY_DLY of 32 and a second retrain
       before the link is up again, such messages come out 305 to 387 cycles after their handshake, or
       about 777, 19 to 22 of them on each of seeds 1 to 3.
   * - ``ll_slot_slip.s2``
     - On the B to A side the copy of flit 2545, read across a slip one cycle into the flit, gets a
       poison with reason 3 where reason 2 is expected, and ``CNT_UNCORR`` of A is 3 with 4 reads
       uncorrectable (``CNT_CORRECTED`` 14 above the symbols corrupted): the decoder took the misread flit
       as correctable. The test passes on the RTL before the three-stage solver and fails after it. Not
       yet traced: either the solver accepts a pattern it should refuse, or a misread flit can decode to
       a codeword and the test's expectation is too strict.
   * - Hold before placement in ``kd_link_tx``
     - ``make synth UNIT=kd_link_tx`` on commit ef98b89 meets setup with +262.5 ps (228,811 cells with 144
       register files, 40,724.9 um2). Its timing before placement shows -17.4 ps of hold slack on a
       register of ``kd_credit_report`` fed straight from an input port, which the hold repair of a
       layout must cover.
   * - Layout
     - ``make pnr`` passes for ``kd_regs``, ``kd_crc_rx`` and ``kd_rs_syndrome`` (commit 170c83e),
       ``kd_rx_order`` (commit edb9ddf), ``kd_lane_rx`` (commit 47a7756, with its tap flag), ``kd_retry``
       (fourth attempt, commit c7d15cd), ``kd_deskew`` (second attempt, commit f684096, RTL of 170c83e),
       ``kd_ll_port`` (commit 50b39d8), ``kd_credit_report``, ``kd_lane_err`` and
       ``kd_train`` (commit 1d72e96), ``kd_stream`` (second attempt, commit cf8b963, the RTL of 1d72e96),
       ``kd_rs_flitbuf`` (third attempt) and ``kd_rs_chien`` (commit ef3311b), ``kd_pack_slot`` (commit
       024ee13), ``kd_rs_enc`` (commit 1aaa0b4, with the port budgets of ``kd_tx_fec``), ``kd_tx_msgq``
       (commit 1b18226, enable on the rising edge) and ``kd_rs_bm_stage`` (commit 26ea14e).
       ``kd_retry`` failed hold repair in clock tree synthesis twice: its write data ran from the port into
       the 50 ps hold time of its register files (-91.9 ps at the buffer limit), and a version with
       registered stores, which was not kept, stopped at -45.4 ps. With the falling-edge write port of the
       register file wrappers (commit 9bbe7ca) it routed with no DRC violation and missed the sign-off check
       by 0.8 ps of hold at the fast corner, on a read address pin fed from the port ``i_rp_rd_seq``. The
       fourth attempt, with hold repair aiming at 40 ps (commit c7d15cd), passes. ``kd_retry`` and
       ``kd_rs_flitbuf`` passed with the write enable on the falling edge. Since commit 5267e2e every write
       enable, and the whole write port of the decoder's error list RAM, launch on the rising edge.
       ``kd_retry`` passed on that RTL (commit f42071e), and ``kd_rs_flitbuf`` has not been laid out on it. ``make synth UNIT=kd_rs_flitbuf`` on it shows -50.0 ps of hold before
       placement at the write data of the error list RAM. ``kd_tx_fec`` laid out whole is a miss with the
       default settings, with +14.0 ps of estimated setup slack after global routing as its best figure.
       Its second attempt, with the settings and reasons in ``config.mk``, still had 2,887 violations at
       80% of the first detailed routing iteration at 16.5 GB and was stopped, so it is a miss after two
       attempts, and it is laid out by its sub-modules instead. ``kd_ll_join`` missed setup after clock tree
       synthesis on commit 170c83e and, with 30% of the period on every port, by 307.1 ps on commit ef3311b
       (``i_crc_calc[15]`` to ``o_vd2_reason[0]``). Its layout with the port budgets of its place in the
       design (commit 8d2d204) has not run. ``kd_crc_fix`` and ``kd_lane_tx`` were stopped
       in detailed routing, and so were ``kd_pack_assembly`` and ``kd_rs_bm_stage.bypass`` at the end of
       their first runs. ``kd_axi_mgr`` was ended twice in detailed routing by the kernel for lack of
       memory while test builds shared the machine. ``kd_rs_fast``, ``kd_rs_forney``, ``kd_axi_sub``,
       ``kd_rx_unpack``, ``kd_rx_msgbuf`` on the line plan and ``kd_pack_plan`` (with its offer bound on
       commit f8ca327) have not been laid out,
       and neither have the three stage sets of ``kd_rs_bm_stage`` and ``kd_rs_chien`` on the three-stage
       solver (``implementation.rst`` lists every module with its state).
   * - Formal and model run times
     - The ``ll_join`` proof is bounded at 13 steps; 16 steps did not finish within its 30-minute limit.
       With the refusal of flits of the previous link its bounded task took 905 seconds at a load average
       of about 30 and 241 seconds at 20 to 27, with 237 seconds of processor time in both runs. With the
       x8 tasks added, the x16 task ``bmc`` took 1,113 seconds and ``bmc_x8`` 315 seconds at a load
       average of 18 to 29, and the ``bmc`` task of the harness before the x8 tasks 1,321 seconds at
       about the same load (``formal.rst``), so a run near the 30-minute limit of a task is possible on a
       loaded machine. The ``rx_msgbuf`` ``order`` task took 584 seconds
       (300 seconds of processor time) at a load average of about 30 after the output stage moved into
       the RAM read register, against the two minutes we aim at per proof. The ``smtbmc yices`` and
       ``abc pdr`` engines did not finish it sooner (both runs were stopped, after 10 and 15 minutes).
       ``axi_otab`` takes 400 to 700 s per direction at a load average of 9 to 15. At load averages of 27 to
       40, ``retry_link`` and ``mode_switch`` can exceed the 300-second limit of ``model/run.sh``.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - LL window in the formal proof
     - The x8 tasks of the ``ll_join`` proof take message numbers 0 to 3 only, because free numbers took
       more than five minutes for a single step. A restart of the window and the wrap of 16-bit numbers
       are therefore proved for beat 0 messages only, and reach the window position through the same
       functions of ``kd_ll_join`` and in simulation (``formal.rst``).
   * - Held window message at the top level
     - A window message stopped in the packer by an abort is held and sent again after the retrain, or
       dropped at a link-down. At the ports a held message cannot be told apart from one still in the
       holding register, because ``o_ll_ready`` is low from the abort in both cases. ``ll_held_down_x8``
       therefore reads the held flag of ``kd_pack_assembly`` by hierarchical path and tries write offsets
       around the window take until an abort holds the message. On seeds 1 to 5 the fourth try (2 cycles
       before the take) held it. A netlist build (``KD_NETSIM``) has no such path, so the test fails there
       rather than run blind. ``align_slip_x8_fec8`` hit ``c_held_taken_again`` once on each of seeds 1, 2,
       7 and 10.
   * - Exact cycles of three model cases
     - ``retry_ack_passes_pointer``, ``retry_ack_during_replay_read`` and ``mode_switch_request_cycle`` need
       one exact transmitter cycle that the ports cannot aim at, so those tests sweep the timing instead.
       ``retry_abort_with_ack`` does not aim the retrain at the ack cycle either.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - Mode switch in the flits ahead of a late link-up
     - A receiver follows the control words of flits that arrive before its own link-up, but at the top
       level no test has such a countdown reach the late adapter: in ``bringup_ready_lost_switch``,
       with the write to ``MODE_REQ`` 35 to 91 cycles after the early adapter's first flit, the first flit
       in the new mode leaves 188 to 496 cycles after the late adapter's first flit on seeds 1 to 3. A
       control flit among early flits is covered only by the unit test ``link_rx_early_up``.
   * - Bring-up after several lost READYs
     - While the late adapter is still coming up, the early one replays on every ``REPLAY_TIMEOUT`` without
       ack progress, and the late adapter's first NAK adds one more. With the reset values the replay
       limit of 8 asks for a retrain after five or six consecutive losses of the same READY (reasoning,
       ``design_review.rst`` E2). ``bringup_ready_lost_twice`` covers two losses. What the retrain then does
       to the late adapter in the align state has not been tested.
   * - Worst stream credit loop of one line
     - The stage budgets of the stream credit loop (``architecture.rst``) put the worst loop of one line at
       160 cycles, above the 150 that 8 KiB of receive buffer covers at 54 bytes per cycle. It needs a
       line that ends in the next flit, a flit that lags behind a slow one with a full write queue, a
       forced round-robin credit report and a two-pass status with status arbiter waits, all in one loop.
       ``stream_goodput`` fails when a stage or the whole loop exceeds its budget, and measured a worst
       loop of 146 cycles (mean 139.1) on seeds 1 to 3, with 97.78% goodput with one channel. Found by
       reasoning. A run of such loops would leave a line of credit short, and no test aims at it.
   * - WRR service bound beside a credit stall
     - A holder that waits for credit resumes its turn when the credit returns. A class that filled
       beside it, or that the first fill turn skipped while it had nothing queued, can then wait for the
       rest of that turn and for the holder's next one, because the holder comes before it in the order of
       the turn (W1 in ``design_review.rst``). The bound of ``interface.rst`` carries one more turn term
       for such a holder, so the waits stay within it, but the bound is looser there than elsewhere.
       ``link_tx_wrr_stall_all`` measured 41 slots for a class of weight 2 beside a holder of weight 15,
       where the bound without the extra term would be 34. A mask of the filled classes would shorten the
       case of the skipped class only and is not built.
   * - Fill shares beside a holder held to part of each flit
     - A fill turn is given only at the first bulk beat of a flit. When the holder's credit runs out
       inside every flit, no fill turn is given in its turn. The fill holder of an earlier turn then leads
       the rest of each flit without a quantum, and the rest of the beats go to the equal fill rotation,
       so by that reasoning the classes beside such a holder do not share by weight (W2 in
       ``design_review.rst``). ``link_tx_wrr_rate_fill`` measures the case and passes: with class 0 held
       to 0.700 of the words by a steady rate of freed lines, weights 4 and 2 get 0.199 and 0.100 on seed
       1. The split that the reasoning predicts was not seen at the ports. The item stays, because the test
       covers one pattern of credit returns only and the assertion on the fill leader is not built.
   * - Final copy queue at a switch from x8 to x16
     - With every beat 0 and window owing a final copy and one flit 15 cycles slow ahead of a switch from
       x8 to x16, a cycle model of the start rule fills the 8-entry queue at every push for as long as every
       x16 flit owes a copy (``design_review.rst``, T10). One more lost start, for example by a hidden copy,
       would overflow it and lose a final copy. No test aims at that pattern. ``a_fc_no_overflow`` checks
       every simulation, and the mixed-width count is not worked through (``architecture.rst``).
   * - Recovery gap
     - A NAK that is lost, or a replay whose first flit fails again, is recovered only by the replay timer,
       which costs up to ``REPLAY_TIMEOUT`` plus 32 cycles per loss. The reset value is 384 cycles, about two
       and a half round trips. The 32 cycles come from one traced run and were not measured directly.
   * - Lost alignment with FEC off
     - With FEC off a lost flit alignment is found after 256 flits in a row that fail their CRC, 1,068
       cycles at x16 and 2,092 at x8 (``link.rst``). A shorter run would retrain under the long error bursts
       that ``lost_ack_timeout`` and ``dr6_lost_credit`` inject, which those tests forbid.
   * - Flits of the previous link after a link-up
     - The joiner and ``kd_rx_order`` mark at link-up (the ``init`` cycle) every flit of the previous link
       that is not yet joined or decided, and refuse it (``link.rst``). Such a flit no longer puts an old
       message number into the new window, and gives the new link no payload, ack, credit, NAK or control
       word. ``link_rx_stale_up`` brings the link up four times with six old flits in the decoder (24
       refused joins on each of seeds 1 to 3), and the ``ll_join`` proof reaches a refused join within its
       13 steps. One case is still open in the receive unit: a flit decided before the link-up, or in its
       cycle, whose corrected beats have not reached the line plan of ``kd_rx_unpack`` by then still
       writes its lines into the class buffers that the link-up cleared, and a control flit decided in
       that cycle still passes its switch word on (Z1 in ``design_review.rst``). The beat in the plan
       stage in the link-up cycle writes none (F6). At the ports the next ``init`` comes at least about 416
       cycles after the abort, and the assertions ``a_init_drained`` and ``a_init_rx_idle`` of
       ``kd_adapter`` check that the receive path has drained and is idle by then. ``e2e_basic``,
       ``down_storm``, ``down_storm.d32``, ``retrain_replay_ll``, ``ll_in_replayed_flit`` and
       ``fec16_storm`` pass on seed 1 with both assertions (``make test``).
   * - Final copy queue and slot reuse
     - The final copy queue of ``kd_ll_join`` has 8 entries, and the count from the rates in
       ``architecture.rst`` gives at most 6 when one is pushed. The count leaves out hidden final copies,
       which wait for their poison verdict and can start later than 4 cycles after they are offered, and
       runs across a mode switch. The joiner keeps a flit's outcome in its decoder slot until the final
       copy leaves, and the margin before the slot is taken again is shown only within one width and
       without hidden copies (22 cycles at x16, 66 at x8). An overflow loses a final copy, and a slot
       taken too early gives the new flit the old outcome. ``a_fc_no_overflow``, ``a_reuse_after_copy``
       and ``a_reuse_after_retire`` check both in every simulation and have not fired. ``ll_fc_stress``
       and ``ll_fc_stress_x8`` (LL in both positions, aimed faults that give final copies and hidden
       messages, slow flits ahead of fast ones, FEC switches) read the occupancy through a probe and print
       its peak. A queue sized by decoder slots, with a flit that takes an unretired slot refused at its
       join, was built and reviewed (Q1 to Q7 in ``design_review.rst``) and not kept: with it
       ``ll_fc_stress`` on seed 3 reached 7 entries at x16 and a speculative copy took a receive index
       whose earlier copy still waited for its final copy, which the present queue does not show on that
       seed.
   * - Status rule without a proof
     - The status rule of the decoder (``architecture.rst``) leaves one of the two cycles after a two-pass
       status free and so bounds every CRC term by 4 cycles. The in-order flit decisions of
       ``kd_rx_order`` rely on that bound (``a_decision_ready`` of ``kd_rx_unpack``). The four ``rs_dec``
       tests feed a real ``kd_crc_fix`` with the decoder's own statuses and fail on a term more than 4
       cycles after its status. On seeds 1 to 3 the worst term came 3 or 4 cycles after its status. The
       decoder model of ``tb_kd_link_rx`` keeps the rule, and the testbench fails on a term other than 2
       cycles after a single-pass status or 3 to 4 after a two-pass one, and on a verdict more than 4
       cycles after its status. The rule is checked by assertions and these tests in simulation, and no
       proof covers it or the term bound.
   * - Flit 0 boundary
     - The receiver opens flit 0 in the first cycle in which one half of the active lanes carries no end
       word. A data word of flit 0 that passes for an end word in both halves at once still delays the
       boundary by a cycle, and with FEC off the receiver then reads 256 failing flits before it retrains.
   * - Two messages per class per flit
     - The planner offers a class only the message in progress and the next one, so a class sends at most
       two short messages per flit. In ``axi_single_beat`` the class 0 queue is never empty in the
       6,000-cycle window, the link carries 0.304 single-beat writes per cycle each way, and a burst of 32
       writes from idle leaves at two, two, then no message per flit, with ``awready`` low while the queue
       is full. The interface rate holds because it asks for the link to take the request lines.
   * - Decoder lag after a slow flit
     - At x16 payload flits arrive exactly as fast as the decoder gives out their beats, so after a flit on
       the slow path the beats of the payload flits behind it, and with them the writes into the class
       buffers and the credit return, stay up to 19 cycles late (the bound in ``architecture.rst``) until
       idle flits come. Each idle flit at x16 without an LL message leaves as beat 0 alone and gives back 3
       cycles, and a flit at x8 keeps its four beats and gives back 4. An idle flit with an LL message gives
       back nothing. In ``rs_dec_directed`` 24 payload flits at x16 after a slow flit are still 15 cycles
       late at the end of the run. Acks, NAKs and credits do
       not wait for the corrected beats. With errors in every codeword nearly every flit takes the slow
       path, so ``stream_goodput`` still writes a line 9.7 cycles after its status on average.
   * - Short idle flits, review gaps
     - The three gaps of the review (``design_review.rst``, S1 to S3) are closed in ``architecture.rst``
       and covered by ``rs_dec_directed`` and ``link_rx_random``. One margin has no test. At x16 with FEC
       off and all 16 decoder slots in use, the slot release of a short flit comes one cycle before the
       next flit in the same slot can be decided. The decoder model of ``tb_kd_link_rx`` holds at most 13
       flits, and at the top level every flit leaves the decoder within 29 cycles of its last beat, about
       8 flit slots at x16, so the decoder never fills. A release in the cycle in which the next flit is
       decided did not occur in the ``link_rx`` tests (seeds 1 to 20), because a flit is normally decided
       at least two cycles before its beat 0 reaches the decision stage.
   * - Short idle flits in the receive unit test
     - The decoder model of ``tb_kd_link_rx`` sends idle flits without an LL message as beat 0 alone, with
       the decoder's beat timing: the first beat 2 cycles after the status at the earliest (4 when the CRC
       term takes two passes) and the beats of a flit back to back. Its statuses keep the status rule of
       the decoder, but their delays are set per test. Only ``link_rx_status_burst`` keeps them within the
       decoder's budgets (2 or 3 cycles after the last beat without FEC, 5 on the fast path, 6 to 22 on the
       slow path). The other tests give statuses up to 30 cycles after the last beat, and their fast
       statuses need not keep the fixed time of the fast path, so two of them can be due in one cycle,
       which the decoder never gives. The model then delays one of them. The ``a_decision_ready`` failure
       reported for an earlier model is traced in ``architecture.rst`` (decoder statuses).
   * - Line limit in the receive unit tests
     - The packer models of ``tb_kd_link_rx`` and ``tb_kd_rx_msgbuf`` limit the lines a flit starts per
       class (credit units) to four, where ``interface.rst`` and the packer limit the lines it writes
       (filled, or ended by a message end). A flit of these models can write more than four lines of a
       class, and a flit of the packer can start more than four. A receive check of the rule
       (``a_lines_per_flit``) therefore fired in ``link_rx_random`` and ``link_rx_unpack`` counted as
       written lines, and in ``e2e_basic`` and ``down_storm`` counted as started lines, so it was not
       kept. The write queue bound of the class buffers rests on the written lines; ``a_wq_no_overflow``
       has not fired in these tests. The ``rx_msgbuf`` proof limits written lines, as the rule does.
   * - AXI drain holds the link
     - The next bring-up waits for the AXI drain of the last link-down, so a local manager that holds
       ``RREADY`` or ``BREADY`` low, or never sends the W beats of an accepted write, keeps the link down.
   * - Zero-strobe window
     - The top-level memory model accepts zero-strobe W beats from its side's link-down interrupt until its
       next link-up, so a zero-strobe fault of the manager port in that window is caught only by
       ``bridge_axi``.
   * - Retrain during a switch
     - Each adapter reports one switch-unfinished bit for its transmitter and receiver together. The
       ``mode_retrain`` model shows that the receiver half is required. Its cost is a rerun in the old mode
       when all four control flits of a switch to less slot space are lost.
   * - Leader tie
     - Equal leader straps are settled by a pseudo-random value; if both values are equal too, neither side
       yields on a crossing switch. The straps must differ, as the port table says.
   * - Area
     - ``kd_flit_packer`` was about 94,000 cells (95,698 with its submodules in ``make synth UNIT=kd_link_tx``,
       43% of the unit). The beat assembly held about 30,000: each of the 16 output words selects from 16
       window words of three class-selected sources with AND-OR terms, and the selects need about 7,900
       buffers. The two planning variants held 28,434 and their state with its slice selects 18,700
       (3,739 flops). The word selects have since been replaced by a rotation per source, which took
       the packer's own logic from 40,496 to 29,174 cells in ``make synth UNIT=kd_flit_packer``. That logic
       now sits in ``kd_pack_slot`` and ``kd_pack_assembly`` (commit 446e3a5), and ``make synth
       UNIT=kd_flit_packer`` gives 91,156 cells for the whole packer on that commit.
       ``kd_axi_bridge`` is 79,652 cells, of which the read and write outstanding tables are 13,069 and
       12,496 (per-ID lists of 64 IDs with their selects).
   * - Two slot tables in the receive unit
     - ``kd_rx_order`` keeps its own copy of the raw headers, the CRC differences and the header correction
       by the status error list, beside the same tables of ``kd_ll_join``, so that it has the pass verdict
       in the cycle of the CRC term. That costs about 550 flops and the header correction twice. One
       table shared by both, with the joiner giving its verdict combinationally, would remove the copy;
       it has not been built.
   * - CRC result up to 6 cycles after the status
     - The lane layer judges every flit 6 cycles after its decoder status, because a CRC term that takes
       two passes in ``kd_crc_fix`` comes 4 to 6 cycles after the status. The 6-cycle bound comes from the
       budget of ``architecture.rst`` and is checked only by ``a_crc_after_status``. Lost alignment is now
       found 3 cycles later, and ``lane_train_align_lost_off`` has 5 cycles of margin (1,035 against
       1,040).
   * - Mutant proofs in CI
     - ``make mutants`` proves each equivalent row again with eqy or SymbiYosys. Row 26 takes about 5
       minutes with six eqy jobs on an idle machine. The four tasks of the two proofs of row 21 took 217,
       35, 368 and 92 seconds, two at a time, at a load average of about 16. The proof of row 21 joins its
       two parts by an argument read from ``kd_rs_dec``, not by a machine-checked step (``formal.rst``).
   * - Tests on the whole netlist
     - Four top-level tests have passed on the netlist of the whole design (commit 7eb534c), each on one
       seed: ``e2e_basic`` (``make netsim UNIT=kd_adapter TEST=e2e_basic SEED=1 BUILD_JOBS=2
       NETSIM_BLOCKS=5000``), then ``fec16_storm.req``, ``mode_walk.req`` and ``ll_cut`` on the same build
       (``implementation.rst``). The other top-level tests have not run on it. A netlist run leaves out the internal probes of
       ``tb_top`` under ``KD_NETSIM`` and the unit's RTL assertions, and ``regs_apb`` leaves out its counter
       saturation step. ``DFFASRHQNx1`` has no cell model.
