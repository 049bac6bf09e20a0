Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by
reasoning or by a probe. Each line gives the reason. A test named here stays in ``dv/tests.list`` and is
listed in ``dv/known_failures.list``, so it runs in every ``make test`` and its failure is reported without
failing CI.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - ``stream_goodput``
     - Stream only, 1,024-byte packets, 16 parity, errors in every codeword, ``PHY_DLY=32``: 92.5% of
       207.36 Gb/s with one channel and 96.3% with four, against 97%, with zero replays. The packer alone
       fills 97.8% of the slot space with one channel (``link_tx_packer_1ch``); where the rest is lost at
       the top level has not been found.
   * - ``reset_a_mid_traffic``, ``link_down_up``
     - At link-down the transmit class queues keep a message whose start has already been sent, and its
       assertion ``a_valid_stable`` fires when the bridges drop their valid. After link-up the rest of that
       message would be sent without its start. The queues must drop partial messages at link-down.
   * - Mutants of six units
     - The rows drawn for ``kd_flit_packer``, ``kd_retry``, ``kd_rs_dec``, ``kd_lane``, ``kd_train`` and
       ``kd_regs`` (14 to 30) are in the table but not yet in CI. Mutants 14, 15 and 16 of the packer survive
       ``link_tx_packer``: a tie in the credit report selection, the continuation test of the two-fragment
       rule, and one extra loop pass in the credit report. Mutant 15 shows a gap in the packer test, which
       needs a case where the rule decides. Mutants 17 and 18 of ``kd_retry`` are killed; 19 to 30 had not
       finished their run.
   * - Timing at 480 MHz
     - Measured after synthesis only (``make synth UNIT=...``, slow corner, ideal clock). Before the packer
       plan was pipelined, ``kd_link_tx`` missed by about 100 ps on the path from the plan register through
       the take count into the class queue window; the pipelined packer has not been timed again.
       ``kd_rs_dec`` and ``kd_link_rx`` have no timing figure yet. No layout has run for the whole design.
   * - LL latency at x8
     - The 14-cycle LL figure is a requirement at x16. At x8 the flit slot is 8 cycles and beat 0 takes
       two, and ``ll_cut_x8`` measures 18 cycles. The test reports the figure and does not fail on it.
   * - CI time
     - A CI run takes about half an hour against the ten minutes aimed at, most of it in building the
       top-level testbench and the mutant copies.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - ``make coverage``
     - The coverage target (90% of lines and branches, the test plan's cover points) does not exist yet.
   * - ``make formal`` in CI
     - The SymbiYosys proofs (``doc/formal.rst``) run with ``make formal`` outside CI; their concurrent twins
       run in ``make test``. ``formal_rx_msgbuf`` fails at seed 3: random initial state drives both RAM
       enables of ``kd_rx_msgbuf`` onto one address during reset and the RAM wrapper's collision assertion
       fires; the RAM enables should be gated by reset. The retry timer and the retrain after
       ``REPLAY_LIMIT`` replays are not proved.
   * - Retry pipeline model
     - The second Murphi model, of the retry controller's pipeline cycle by cycle, is not written. The
       mode-switch model has one direction only, so the rule for a retrain while either direction is still
       switching is derived, not checked.
   * - Layout of the whole design
     - ``make pnr`` runs unit by unit. The whole design is past 40,000 cells and has not been laid out.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - item
     - reason
   * - LL link-down sweep
     - After a link-down ``kd_ll_port`` gives pending LL copies an aborted verdict after a fixed 64 cycles,
       not on a signal that the link layer has drained. A later verdict from the receiver for such a copy is
       dropped.
   * - Single-beat AXI writes
     - The subordinate spends one extra cycle per write burst on its AW descriptor, so single-beat writes
       run at one per two cycles.
   * - Link-up edge
     - The bridges register the link-down level, so a request accepted in the cycle of link-up still gets
       SLVERR.
   * - Lost flit alignment
     - ``kd_train`` detects lost flit alignment only after 8 uncorrectable flits in a row. With FEC off it
       relies on the replay-limit retrain.
   * - Retrain during a switch
     - Each adapter reports one switch-unfinished bit for both its directions, which is more cautious than
       the model's rule: if all four control flits of a switch to less slot space are lost, the link comes up
       in the old mode and the switch runs again.
   * - Leader tie
     - Equal leader straps are settled by a pseudo-random value; if both values are equal too, neither side
       yields on a crossing switch. The straps must differ, as the port table says.
   * - Area
     - ``kd_crc_fix`` is about 40,000 cells (sixteen parallel table lookups), ``kd_tx_fec`` about 40,000,
       and each transmit class queue keeps 16 lines of 512 bits in flops with three read ports.
