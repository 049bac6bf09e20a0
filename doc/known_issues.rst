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
   * - ``stream_goodput``
     - Stream only, 1,024-byte packets, 16 parity, errors in every codeword, ``PHY_DLY=32``: 92.56% of
       207.36 Gb/s with one channel against 97%. Four channels reach 97.96%. With one channel the link is
       bound by credit: the loop of a receive line averages 153 cycles (worst 158) against the 144 of the
       budget table, and the excess lies in the receive path, between the decoder status and the write into
       the receive buffer (11.7 cycles against 2) and in the peer header check (68 against 63). That leaves
       the planner about 3 cycles on average to use returned credit, where it needs about 11. Three attempts
       were made (the last moved the figures from 90.8% and 96.99%), so the miss stands at its best figure
       and the next step is a shorter receive path. The stage printout is in ``dv/tb/tb_credit_loop.svh``.
   * - ``ll_cut_x8``
     - 18 cycles at x8 against the 14 of the LL latency requirement, which names no width: holding register
       1, wait for the slot decision up to 7, decision to the pins 5, high half of beat 0 1, receive lanes 3,
       LL tap 1. The first output beat needs bytes 24 to 31 of the message, which come in the high half of
       beat 0. Reaching 14 needs an LL position in beat 2 of the x8 flit, a change of the flit format.
   * - ``replay_goodput.s7``
     - 94.80% against 95% on seed 7 (seed 1 gives 95.08%, seed 8 95.02%). A replay costs about 37 flit
       slots at ``PHY_DLY=32``, so one uncorrectable flit per 1,000 costs about 3.7%. The figure is the
       ratio of two windows of four random channels, and stretches of one channel run at the one-channel
       rate of ``stream_goodput``, so the error-free window moves between seeds. Seed 1 fell from 97.08% to
       95.08% with the packer changes (credit used a cycle sooner, 96.40% alone, and the WRR turn); which
       part of the two windows moved has not been measured.
   * - ``axi_single_beat``
     - In the merged design the window counts 3,650 single-beat writes offered and taken and 3,649 W beats
       taken (0.9997 against 1.00), so once a W beat was taken a cycle after its AW. Reads stay at 1.00. The
       test passed on the bridge branch before the packer changes were merged. The cycle has not been found.
   * - ``link_tx_wrr_ratio``
     - The WRR turn now moves to the next class with words on offer, and the turn holder keeps the lead
       while its deficit lasts, so shares match the weights within 1% when every class can use its share.
       The test still gives weight 15 to class 1, whose 32 receive lines hold it to about 72% of the slots
       in the unit test's credit loop, and then the class after it takes most of the leftover (weights
       ``0x111111f1``: class 2 gets 0.113 against 0.045). The specification gives no rule for sharing the
       slots a credit-bound class leaves.
   * - ``mutant_21``
     - Survives ``rs_dec_directed`` and is probably equivalent: a stage's state is read only in the cycle
       after it is loaded for an active codeword. The eqy run on the whole ``kd_rs_dec`` with those
       registers unmatched stopped at its 40-minute limit after 3,202 of 18,876 partitions. The two waivers
       of the table are taken by rows 3 and 13.
   * - Layout
     - Only ``kd_regs`` has passed ``make pnr``, with an older hold margin. ``kd_tx_fec`` is a miss after two
       attempts: it reaches global routing with +12.0 ps of estimated setup slack, and detailed routing has
       not finished (the kernel ended one run for lack of memory at 10.4 GB; a third run was stopped after 77
       minutes in detailed routing with 2,276 violations left, at up to 14.5 GB). No other unit has been laid
       out.
   * - Formal and model run times
     - The ``ll_join`` proof is bounded at 13 steps; 16 steps did not finish within its 30-minute limit.
       ``axi_otab`` takes 400 to 700 s per direction at a load average of 9 to 15. At load averages of 27 to
       40, ``retry_link`` and ``mode_switch`` can exceed the 300-second limit of ``model/run.sh``.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - Tests on a netlist
     - ``make gatesim`` checks reset from X on a netlist in Icarus, including the whole design. No test has
       run on a netlist, because the testbenches need Verilator, which ignores the specify blocks through
       which the ASAP7 flip-flop models are clocked. Flip-flop models of our own would be needed.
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
   * - Recovery gap
     - A NAK that is lost, or a replay whose first flit fails again, is recovered only by the replay timer,
       which costs up to ``REPLAY_TIMEOUT`` plus 32 cycles per loss. The reset value is 384 cycles, about two
       and a half round trips. The 32 cycles come from one traced run and were not measured directly.
   * - Lost alignment with FEC off
     - With FEC off a lost flit alignment is found after 256 flits in a row that fail their CRC, 1,068
       cycles at x16 and 2,092 at x8 (``link.rst``). A shorter run would retrain under the long error bursts
       that ``lost_ack_timeout`` and ``dr6_lost_credit`` inject, which those tests forbid.
   * - LL copies after a whole-flit slip
     - A slip of every lane by a whole number of flit slots keeps the flit boundary. When it falls between
       two flits the receiver reads the flit before it twice whole, and the LL message in it commits twice.
       No test covers it, and the lane model would read every later flit as misread.
   * - Stale LL copy after a quick link-up
     - A copy pending at a link-down gets its aborted verdict in the next cycle in which the receive path is
       idle. If the link is up again before that and flits keep coming, the receive path is not idle until
       the next link-down, and an index that wraps onto the copy trips ``a_index_free``. Only a receiver
       fault leads there, because training takes longer than the drain. A fix needs a drain marker per flit
       in ``kd_ll_join``. In every top-level run each pending copy got its verdict from the receiver.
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
     - ``kd_flit_packer`` is about 94,000 cells and ``kd_axi_bridge`` 79,652, of which the read and write
       outstanding tables are 13,069 and 12,496 (per-ID lists of 64 IDs with their selects).
   * - Mutant proofs in CI
     - ``make mutants`` proves each equivalent row again with eqy. Row 26 takes about 5 minutes with six eqy
       jobs on an idle machine.
