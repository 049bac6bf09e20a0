Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by
reasoning or by a probe. Each line gives the reason. A failing test stays in ``dv/tests.list`` and is named
in ``dv/known_failures.list``, so it runs in every ``make test`` and its failure is reported without failing
CI. The same list names the coverage target (``coverage``) and each surviving mutant (``mutant_<id>``) while
they are missed. Figures are from ``make test`` on seed 1 unless a line says otherwise.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - ``stream_goodput``
     - Stream only, 1,024-byte packets, 16 parity, errors in every codeword, ``PHY_DLY=32``: 90.8% of
       207.36 Gb/s with one channel and 96.99% with four, against 97% on both, with zero replays. Before the
       packer was pipelined and the receive buffer freed a line at its read, the figures were 92.5% and 96.3%.
       The packer alone fills 97.8% of the slot space with one channel (``link_tx_packer_1ch``). The test now
       prints the credit loop by stage and where the slot space goes (``dv/tb/tb_credit_loop.svh``), but that
       breakdown has not been read yet, so the loss with one channel is not located. Two attempts were made
       at the target, the second one this round.
   * - ``ll_cut_x8``
     - The LL latency requirement is 14 cycles and names no width. At x8 the flit slot is 8 cycles and beat 0
       takes two, and the test measures 18 cycles.
   * - ``reset_a_mid_traffic.s3``
     - At seed 3 (cycle 5733) the LL output of A reuses receive index 13 after A's reset, while the B to A
       scoreboard still holds the copy with that index from before the reset. Whether the reset must clear
       the scoreboard or the LL port must keep indices apart across its reset is not settled.
   * - ``peer_restart``, ``reset_first_access``, ``link_disable_a``, ``link_disable_b``
     - The scoreboard requires every AXI read outstanding at a link-down to be answered with SLVERR before
       the next bring-up, and some long reads are not (``peer_restart`` at cycle 5460, outstanding since the
       link-down at 4569). In ``link_disable_a`` and ``link_disable_b`` a stream packet cut at the link-down
       also arrives short without the expected ending. ``interface.rst`` says SLVERR answers continue "until
       link-up", so the bound is the testbench's reading, and the specification has to state it.
   * - Lost flit alignment with FEC off
     - The lane layer counts only uncorrectable flits, so with FEC off a lost alignment is found only through
       the replay limit. A rule that also counts flits failing their CRC after correction was built and taken
       out: ``dr6_lost_credit`` and ``lost_ack_timeout`` corrupt long runs of flits, retrained under it, and
       after the retrains the lane model saw messages of A starting before the last one ended (cycle 3051 of
       ``lost_ack_timeout``). That points at a fault in the replay after a retrain that these tests did not
       reach before, and it has not been located. ``lane_train_align_lost_off`` tests the withdrawn rule and
       fails; ``lane_train_align_lost_p16`` passes, because with 16 parity the slipped flits are
       uncorrectable.
   * - ``align_lost_fec0``, ``align_lost_fec16``
     - After the lane model slips every lane by one cycle, speculative LL copies of the flits around the slip
       carry other tags and verdicts than the scoreboard expects (cycles 3366 and 3369). The rules for LL
       copies of flits read across a slip are not written in ``interface.rst``. With 16 parity the retrain
       starts 54 cycles after the slip.
   * - ``replay_goodput.nak``, ``mode_switch_replay.nak``
     - With ``+NAK_CHECK`` the testbench requires every valid NAK to be answered by a replay from the flit
       after its ack within 128 cycles. In both tests a NAK is not answered that way (``replay_goodput``
       cycle 32627, NAK naming 650). Whether the check's handling of acks that arrive before the replay is
       right has not been settled. The same tests without the check pass.
   * - ``coverage``
     - ``make coverage`` in the final CI run: lines 99.6% and branches 98.2% of ``rtl/`` as Verilator counts
       them (3,799 line points), over the tests that passed, against 90%. 8 of 67 cover points are missed: a
       retrain under traffic (the tests that retrained before no longer do), FEC off at x8, a control flit
       with LL present (which the flit rules may exclude), the aimed error kinds of the lane model (beat 0,
       LL descriptor, LL bit, whole codeword) and the aborted LL verdict.
   * - ``mutant_21``, ``mutant_26``
     - Survive their tests and are probably equivalent (21 removes a power gate of a Berlekamp-Massey stage,
       26 runs a loop pass past the last lane), but neither has a proof. The two waivers of the table are
       taken by rows 3 and 13.
   * - ``mutant_28``, ``mutant_31``
     - 28 sets the payload bytes of DOWN and READY sideband messages, which no test checks. 31 changes which
       class is charged in the weighted round robin, which no test measures. Each needs a test.
   * - Timing at 480 MHz
     - After synthesis (``make synth UNIT=<module>``, slow corner, ideal clock) every unit that has a figure
       meets the clock. ``kd_rs_dec``, ``kd_link_rx``, ``kd_link_tx`` and the whole design have no figure.
       ``kd_rs_chien`` picks the Forney factor with a run-time multiply and modulo 255 on mode and half
       signals, which breaks the rule against dividing signals and stalls Yosys for over 50 minutes. Constant
       tables per mode are the fix and are not made. An earlier run of the whole design ran out of memory at
       20 GB.
   * - Layout
     - Only ``kd_regs`` has passed ``make pnr``, with an older hold margin. A run of ``kd_tx_fec`` reached
       global routing with +12 ps of estimated setup slack and was stopped in detailed routing after 34
       minutes, unfinished. The synthesized netlist of the whole design has not been simulated.
   * - Formal run times
     - The ``ll_join`` proof is bounded at 13 steps (392 s); 16 steps did not finish within its 30-minute
       limit. Under load the ``axi_otab`` proofs take 5 to 10 minutes, and the ``tx_msgq`` tasks ``order`` and
       ``cover`` have reached their 30-minute limit at a load average of 45.
   * - ``make model`` time
     - At load averages of 27 to 40, ``retry_link`` and ``mode_switch`` can exceed the 300-second limit of
       ``model/run.sh``, which then fails.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - Directed tests from the models
     - The cases of ``protocol_model.rst`` (``mode_switch_request_cycle``, ``retry_ack_during_replay_read``,
       ``retry_abort_with_ack``, ``mode_retrain_before_ack``, ``mode_retrain_follower_done`` and the others
       in its table) are not written as tests under their own names. The switch drain fault that
       ``retry_pipe`` found is fixed in ``kd_flit_packer``, with no top-level test of it yet.
   * - Gate-level check
     - The run of the synthesized netlist in Icarus from X is not a make target and has been made for
       ``kd_regs`` only.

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
   * - Stale LL copy after a quick link-up
     - A copy pending at a link-down gets its aborted verdict in the next cycle in which the receive path is
       idle. If the link is up again before that and flits keep coming, the receive path is not idle until
       the next link-down, and an index that wraps onto the copy trips ``a_index_free``. Only a receiver
       fault leads there, because training takes longer than the drain.
   * - Retrain during a switch
     - Each adapter reports one switch-unfinished bit for its transmitter and receiver together. The
       ``mode_retrain`` model shows that the receiver half is required. Its cost is a rerun in the old mode
       when all four control flits of a switch to less slot space are lost.
   * - Leader tie
     - Equal leader straps are settled by a pseudo-random value; if both values are equal too, neither side
       yields on a crossing switch. The straps must differ, as the port table says.
   * - Area
     - ``kd_flit_packer`` is about 94,000 cells and ``kd_axi_bridge`` about 78,000, of which each AXI
       outstanding table is about 11,700 (per-ID lists of 64 IDs with their selects). ``kd_axi_bridge`` lost
       slack (+657 to +243 ps) because the link-down input now reaches the table update in the same cycle.
