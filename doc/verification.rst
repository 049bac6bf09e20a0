Verification plan
=================

We verify the adapter at two levels. The hardest units have testbenches of their own, and two complete
adapters run back to back through a lane model under a class-based, constrained-random testbench. One
transaction-level reference model, written from ``interface.rst`` without reading the RTL, feeds the
scoreboard. Expected values come from that model or from an independent implementation (galois and reedsolo
for Reed-Solomon, zlib for the CRC), never from the design. Vectors are written at test time into the build
folder.

Every test runs under Verilator with assertions on, from random initial state (``--x-assign unique
--x-initial unique`` at build, ``+verilator+rand+reset+2`` at run), on a fixed seed. A cycle watchdog ends a
hung run as a failure. ``make test`` runs every test in ``dv/tests.list``; ``make test TEST=name SEED=n
PHY_DLY=n`` runs one. A test that measures a target prints a ``RESULT`` line with the figure and the target.

Testbench
---------

- Lane model, one per direction: ``PHY_DLY`` cycles of channel delay, per-lane skew of 0 to 4 cycles, lane
  reversal, random symbol errors aimed at exact codeword symbols (it follows ``o_tx_flit_start`` and the
  flit layout), bursts, a stuck lane, uncorrectable flits, and sideband delay and corruption. An aimed
  fault picks its flit by type, sequence number, credit class, LL bit or NAK bit, and the sideband can
  lose the next message of a given type. Single symbols can also be aimed at random at the LL positions
  of flits with a message (in beat 0, or in the window once its header word is at the pins) and at the
  LL bit of payload flits without one, and slow flits with 3 to t errors in both codewords can be
  followed by runs of fast ones with 1 or 2. The lanes can slip by a few cycles, which loses the flit
  boundary, or by one whole flit slot from a chosen transmit cycle. A whole-slot slip takes every lane at
  the same transmit cycle, so the receiver keeps its boundary and reads one slot twice: the flit before
  the slip twice whole when the slip falls between two flits, and otherwise the flit it falls in first
  mixed with the rest of the flit before and then whole.
- Generators: AXI managers on both subordinate ports and memory models behind both manager ports, stream
  sources on all four channels and sinks with random ``tready``, LL sources, and an APB driver.
- Scoreboard: every bulk message exactly once and in order per class, channel and AXI ID; AXI data end to
  end; every LL copy exactly one verdict with the rules of ``interface.rst``; LL and verdict latencies.

The LL model follows each placed message through every read of its flit. It checks that the transmitter
numbers the messages it places one after another from 0 after a bring-up and through retrains. A
message lost in a flit cut by a retrain or a link-down keeps its number, and the flit need not reach the
pins, so the count may skip one number for each accepted message lost since the last placed one. It settles repeats by message, in the order of the verdicts at the pins: a read whose flit
passes is a repeat when an earlier verdict delivered the same message (a commit, or a poison with reason 1
that a final copy follows). A message is delivered at most once. A fresh message whose flit passed with
no correction in bytes 0 to 63 and that is aborted counts as an error unless the receiver's link dropped
between 64 cycles before its copy and its verdict. In tests whose drops are all retrains the drop must
also come no more than 16 cycles after the last beat of the flit, because a retrain aborts only copies of
flits that it cut. The model does not keep the receiver's window of 32 numbers,
since a read of the same flit can come at most 16 numbers late.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - test
     - unit
     - what it checks
   * - ``rs_dec_rand``, ``rs_dec_directed``, ``rs_dec_switch``
     - ``kd_rs_dec``
     - decode of 0 to t and more than t errors in every mode against galois and reedsolo vectors, errors in
       parity, beat 0, positions 0 and 127, bursts, slow-path flits followed by fast ones, status before
       beats, latency and throughput. Idle flits without an LL message leave as beat 0 alone, also an
       uncorrectable flit whose received header reads idle, and the beat output catches up after a slow
       flit within the lag and counts that ``architecture.rst`` derives from the latency budgets (24
       payload flits at x8 and at x16, and short flits among payload flits at x16). A ``kd_crc_fix`` fed
       by the decoder's own statuses must give every CRC term at most 4 cycles after its status, and
       ``rs_dec_switch`` sweeps two-pass statuses followed by fast and unprotected ones over the flit
       phase.
   * - ``fec_tx``, ``fec_crc_rx``
     - ``kd_tx_fec``, ``kd_crc_rx``, ``kd_crc_fix``
     - CRC and parity against zlib and reedsolo in every mode with mode changes between flits; the CRC
       correction term for random error patterns
   * - ``link_tx_packer``, ``link_tx_retry``, ``link_tx_ll_number``, ``link_tx_long_x8``
     - ``kd_link_tx``
     - flit tiling and packer rules, efficiency with 1,024-byte messages, WRR shares, LL take latency,
       credit reports and their ties, short messages of one class behind a continued segment; NAK mid-window, NAK of the oldest flit at wrap, NAK during a replay, timeout replay,
       full window, DR1 and DR9 replays, the protocol-model counterexamples, x8 flits planned in two
       halves with the LL window, and six aborts in the cycle after a window decision whose message must be
       sent first after the retrain. In every ``link_tx`` test the message number of each LL descriptor
       sent, in beat 0 and in the window, must equal the testbench's own count: one number per message
       taken, from 0 at ``init`` or reset and kept through retrains, where a message in a flit whose last
       beat the abort stopped is lost with its number and a held window message keeps its own.
       ``link_tx_ll_number`` offers a message at every chance through replays, eight retrains at x8
       (four of them holding a window message), a switch to x16 with a retrain there, the wrap with 65535
       in beat 0 and 0 in the window of one flit, a link-down that drops a held message (one
       ``o_ll_drop``), and a reset, and each of its three links must start from 0.
       ``link_tx_wrr_bound_stall`` sends more than 65,536 messages at x16 on seeds 1 to 3, so the wrap is
       also checked in beat 0 alone. ``link_tx_long_x8`` sends stream messages of 254 to 258 words, around
       the 255-word cap of an offer bound, at x8 with LL in beat 0 and the window of every flit, at six
       credit delays and across FEC switches, and every message must end with its EOM
   * - ``link_rx_unpack``, ``link_rx_msgbuf``, ``link_rx_repeat``, ``link_rx_quick_up``,
       ``link_rx_ll_number``, ``link_rx_ll_reorder``, ``link_rx_stale_up``, ``link_rx_win_lookalike``,
       ``link_rx_status_burst``, ``link_rx_early_up``, ``link_rx_random.short_reset``
     - ``kd_link_rx``
     - every acceptance case, NAK once per episode, a corrupted header, LL verdict cases, out-of-order
       statuses, three segment headers in a beat, line writes from short messages; payload and idle flits
       read twice whole in every mode and width, with a corrected message number and a repeat that
       overtakes the first read; fresh messages in NAK and timeout replays; message numbers inside, at
       and beyond the window, across the wrap and after link-up; 900 flits with 16 in the decoder, slow
       statuses and flits read twice; 24 link-downs with flits held and traffic resumed at once,
       each drained within 120 cycles with every owed verdict given first. The decoder model keeps the
       decoder's beat timing and sends idle flits without an LL message as beat 0 alone, and
       ``link_rx_random`` must see the release of such a flit in the cycle in which the next beat 0
       reaches the decision stage. The model keeps the status rule of the decoder, and every CRC term must
       come 2 cycles after a single-pass status or 3 to 4 after a two-pass one. ``link_rx_status_burst``
       gives the densest statuses the rule allows, with status delays within the decoder's budgets, and
       must see a two-pass flit whose first beat leaves in the cycle of its term, 4 cycles after its
       status. Error episodes that open before the NAK of the previous one is sent
       share it. ``link_rx_stale_up`` brings the link up four times with six flits of the old link still
       in the decoder (LL, payload with sequence 0, control, uncorrectable), which are refused while the
       new link reuses their message and sequence numbers. ``link_rx_early_up`` sends eight rounds of
       flits while ``i_link_down`` is still high (payload with LL, an idle and a control flit, a CRC
       failure, slow statuses), lowers it between flits or inside the last early flit, and checks that no
       early flit delivers a line, moves the ack or raises a NAK, that its LL messages commit and its
       header and control words are used, and that the first gap after the link-up raises the NAK and the
       replay from sequence 0 is delivered once; type 1 flits read at x8 with window-shaped data in
       words 32 and 33, which must give no window copy. ``link_rx_random.short_reset`` holds the reset in
       mid-traffic for one cycle. ``link_rx_msgbuf`` drives the line plan with one class buffer, adds
       ``init`` in the cycle a line-closing fragment is planned and in the cycle its plan is applied, and one
       short message into the empty buffer. With ``+TRACE=<file>`` the receive testbenches write the line
       ports, the freed counts and the RAM writes of the class buffers every cycle, to compare two versions
       of the RTL
   * - ``bridge_axi``, ``bridge_stream``, ``bridge_ll``
     - ``kd_axi_bridge``, ``kd_stream``, ``kd_ll_port``
     - AXI bursts with mixed IDs and backpressure, 32 outstanding, link-down at every stage; stream
       packets from 1 byte on four channels and link-down mid-packet; LL lengths 1 to 56, verdict keys,
       link-down with copies pending, verdicts on both verdict lanes in one cycle; raw beats at x16 and x8
       with the LL window and a width switch every few flits while final copies wait, with the tap flag
       of the lane layer a cycle ahead, where the first beat of every x8 copy must leave in the cycle
       after its tap
   * - ``lane_train_bringup``, ``regs_apb``
     - ``kd_lane``, ``kd_train``, ``kd_regs``
     - bring-up with skew, reversal and a stuck lane in both widths; every register, W1C, counters, an
       access in the first cycle after reset; in every ``lane_train`` test, the CRC-8 of each sideband
       message sent, that payload bits its type does not define are zero, and that the sideband valid is
       low while an adapter is in reset and in the first cycle after (``lane_train_peer_reset`` lands one
       reset on the third byte of a message)
   * - ``link_tx_wrr``, ``link_tx_wrr_ratio``
     - ``kd_flit_packer``
     - weighted round robin shares of saturated classes against the share rule of ``interface.rst``,
       each between 0.9 and 1.1 times its target share. ``link_tx_wrr`` runs every class active (weights
       0 to 7, and equal weights with messages of 64 to 1,024 bytes) and four classes with weights 8, 4,
       2 and 1; ``link_tx_wrr_ratio`` runs a light class after idle or heavier classes (weights 1 against
       15, 2, 4 and 8 on three classes, and others), and a class of weight 1 that joins a class of weight
       4 after it ran alone for 20,000 cycles. In two of its cases class 1 has weight 15, and its
       32 receive lines can hold it below its weight share. The test measures class 1 alone first,
       expects the smaller of its weight share and that figure, and checks every other class against
       its weight share of what class 1 leaves
   * - ``link_tx_wrr_stall``, ``link_tx_wrr_stall_fill``
     - ``kd_flit_packer``
     - shares around credit stalls of a turn holder. The peer frees no line of the holder until it has
       kept the turn for 8 cycles with words queued and no credit, then for 2,000 cycles more, and then
       frees every line due. The 1,500 cycles after each of 20 stalls are summed and checked against the
       share rule, with the holder measured alone through the same stalls first.
       ``link_tx_wrr_stall`` runs a stream class of weight 15 beside three of weight 2 or beside
       weights 4 and 2, and class 1 (32 receive lines) of weight 15 beside three stream classes of weight
       2. It prints the shares of the other classes during the stalls and the deepest debt they reach.
       ``link_tx_wrr_stall_fill`` checks those shares during the stalls against the weights, for the case
       with weights 4 and 2

Two unit tests failed on a seed other than 1 because of faults in their testbenches, which are now fixed:

- ``bridge_ll`` on seed 2 took the aborted verdict of an LL copy that leaves in the cycle after its flit
  was cut for a sweep before the receiver drained. The scoreboard now marks such a copy when it leaves.
  ``make test TEST=bridge_ll SEED=2`` passes on commit 99b9fa9 and counts one copy that left after the
  abort of its flit.
- ``rs_dec_reset`` on seed 3 failed its stimulus check, which asked for a flush with a beat other than the
  last, because every odd cut flit of its vectors was cut after three beats. Such a flit now takes the
  flush with its third beat, and the check asks for the case once two flits are cut. ``make test
  TEST=rs_dec_reset SEED=3`` passes on commit 99b9fa9 with one such flush.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - requirement or case
     - pass condition
   * - ``e2e_basic``
     - two adapters end to end, FEC off, replay on, random CRC errors
     - scoreboard clean
   * - ``ll_cut``
     - LL latency with every bulk class saturated
     - worst case at most 14 cycles at x16, every verdict within 10 cycles; histogram printed
   * - ``ll_cut_x8``
     - as ``ll_cut`` at x8, with the LL window in beat 2
     - worst case at most 14 cycles, as the requirement names no width, and every verdict within 10
       cycles, also where a flit owes two
   * - ``fec16_storm``
     - up to eight symbol errors in every codeword, 16 parity, ``PHY_DLY=32``
     - zero replays, no lost slot, verdicts within 10 cycles (at most two errors per codeword) and 40
       cycles
   * - ``mode_walk``
     - firmware mode and width switches under traffic, with injected errors
     - no bulk loss, both ends agree, at most 256 cycles without payload in a switch; the longest
       payload gap in recovery from errors between switches is reported against a derived bound
   * - ``stream_goodput``
     - stream goodput, 1,024-byte packets, 16 parity, errors in every codeword; prints the credit loop of
       one channel by stage, what held the planner's offer of that channel below a full flit, and the
       slot space of both windows
     - at least 97% of 207.36 Gb/s, zero replays
   * - ``replay_goodput``
     - one uncorrectable flit per 1,000, 8 parity, ``PHY_DLY=32``
     - at least 95% of the same run without errors; nothing lost, duplicated or reordered
   * - ``dr1_replay_bulk_w1``
     - DR1, R3
     - replayed flits with and without LL in beat 0, LL waiting
   * - ``dr5_ll_b2b``
     - DR5
     - back-to-back LL messages within 14 cycles each
   * - ``dr6_lost_credit``
     - DR6
     - the run finishes after the last credit report of an exhausted class is lost
   * - ``dr7_nak_wrap``
     - DR7, NAK of the oldest flit at sequence wrap
     - replay from the oldest flit with 64 outstanding
   * - ``hdr_corrupt``
     - a corrupted header whose acks and credits must be discarded
     - scoreboard clean, no credit or ack taken from it
   * - ``lost_ack_timeout``
     - a lost ack leads to a timeout replay
     - replay counted, scoreboard clean
   * - ``ll_in_replayed_flit``, ``ll_in_replayed_flit_x8``
     - an LL message in a flit that is later replayed, at x16 and at x8
     - one verdict per copy, the message is not replayed, at least one fresh message in a replayed flit
       commits in each direction, and no fresh message from a passing flit is aborted
   * - ``mode_switch_replay``
     - a mode switch while a replay is in progress, DR9, R1
     - no bulk loss
   * - ``retrain_replay``, ``retrain_replay_p8``
     - ``CTRL.RETRAIN`` on either side twelve times under saturated AXI and stream traffic, eight times just
       after a NAK replay reaches the transmit pins, FEC off and 8 parity, ``PHY_DLY=32``
     - nothing lost, duplicated or reordered, message structure intact across flits cut by the abort, no
       link-down
   * - ``retrain_replay_ll``, ``retrain_replay_ll_x8``
     - the same with LL messages at 20% of the slots, FEC off, at x16 and at x8
     - as above, one verdict per LL copy, and no fresh message from a flit that arrived whole is aborted
   * - ``retrain_switch``
     - ``CTRL.RETRAIN`` shortly after each of four mode and width switches, with uncorrectable flits
     - every switch ends in its requested mode, nothing lost, duplicated or reordered, no link-down
   * - ``spare_repair``
     - a spare lane brought in under traffic
     - payload continues, scoreboard clean
   * - ``reset_a_mid_traffic``
     - reset of one adapter alone in mid-traffic; APB and AXI access in the first cycle after reset
     - access answered as specified, link comes back
   * - ``link_down_up``
     - link-down and link-up under traffic
     - SLVERR, stream ``tuser`` on cut packets, aborted LL verdicts, R4
   * - ``peer_restart``
     - reset of B alone under saturated traffic on every class, ``PHY_DLY=32``
     - A takes the link down within the derived bound, both train again, traffic resumes, and the
       link-down outcomes below hold
   * - ``link_disable_a``, ``link_disable_b``
     - ``CTRL.LINK_EN`` cleared and set again on one side under saturated traffic
     - both sides take the link down within the derived bounds, stream input is counted as dropped,
       the link-down outcomes below hold
   * - ``reset_first_access``
     - reset of both, then of each adapter alone under traffic, with an access on every input port in
       the first cycle after reset
     - APB completes with the ID, AXI gets SLVERR (a whole burst for a read), the stream packet is
       dropped and counted, the LL message waits for link-up and is delivered
   * - ``axi_drain_slow``
     - B clears ``CTRL.LINK_EN`` and sets it again at once while A's manager takes R and B in one cycle
       of ten
     - A's drain outlasts a bring-up, the next link-up waits for it, and the link-down outcomes below
       hold
   * - ``axi_single_beat``
     - single-beat AXI writes, then reads, saturated
     - an AW or an AR taken in every cycle one is offered below 32 outstanding, and the W beat of each
       write in the cycle after its AW (W beats are counted over the window shifted by one cycle)
   * - ``down_storm``, ``down_storm.d32``
     - 28 to 40 random resets of either adapter, ``CTRL.LINK_EN`` toggles, lane slips, ``CTRL.RETRAIN``
       and ``MODE_REQ`` writes under saturated traffic on every class, also during the bring-up and the
       drain of the event before
     - the link-down outcomes below hold, a retrain is up again within the retrain limit, a bring-up
       with no other event in it is up at both ends within the bring-up time of ``link.rst`` (1,115 + 3D
       + 2L, from the later entry into the param state as read from ``STATUS``), both ends agree on the
       mode, and every count balances after the final drain
   * - ``align_lost_fec0``, ``align_lost_fec16``
     - every lane from A to B slips by one cycle under traffic, FEC off and 16 parity
     - retrain starts within the derived bound and is up within 16,384 cycles, no link-down, nothing
       lost or duplicated
   * - ``align_slip_fec0``, ``align_slip_x8_fec8``
     - every lane from A to B slips by 2 cycles (x16, FEC off) or 3 cycles (x8, 8 parity) under traffic
       with LL in half the slots
     - as ``align_lost``, the copies of flits read across the slip follow ``interface.rst``, and no
       fresh message from a flit that arrived whole is aborted
   * - ``ll_slot_slip``, ``ll_slot_slip_x8``
     - 16 whole-slot slips, alternating between directions, under saturated bulk traffic and LL in 60%
       of the slots: between two flits and inside a flit, each after a payload flit with LL and after
       an idle flit with LL (bulk paused for those). The seed picks the mode (seed mod 3: FEC off, 8 or
       16 parity), with correctable symbol errors in 10% of the flits when FEC is on
     - the link stays up with no retrain, bulk exactly once and in order, one verdict per LL copy,
       every LL message whose flit passed in some read delivered exactly once and no other message
       delivered, every case run at least once, and the receive counters against the lane model:
       ``CNT_CRC_FAIL`` with FEC off and ``CNT_UNCORR`` with FEC on equal to the reads across a slip, and
       ``CNT_CORRECTED`` equal to the symbols corrected in every read, both reads of a flit counted
   * - ``retrain_phase_x8``
     - Y2: ``CTRL.RETRAIN`` of A with its access phase on each of the eight cycles of A's flit slot in
       turn, three times each, at x8 and 8 parity under saturated AXI and stream traffic with LL in 30% of
       the cycles
     - ``o_link_up`` of A falls in each of the eight cycles of the slot at A's pins at least once, bulk
       exactly once and in order (no stale words delivered), the lane model's format checks on every
       flit, one verdict per LL copy, no fresh message from a flit that arrived whole aborted, no
       link-down. The cycle in which ``o_link_up`` falls is how the abort shows at the ports. A cycle
       that the 24 planned rounds miss gets up to 16 extra rounds, aimed with the shift from write
       offset to slot cycle seen most often, and the test prints how many of the eight cycles the
       planned rounds hit
   * - ``ll_control_slots``, ``ll_control_slots_x8``
     - Y3: eight FEC switches at x16 and at x8 under saturated bulk traffic with LL in 40% of the cycles
     - every LL message within 14 cycles; the messages accepted within two slots of a control flit and
       those in the flit just ahead of a control flit are counted and their worst latency printed, and
       neither group may be empty
   * - ``ll_held_down_x8``
     - Y4: x8, FEC off, saturated bulk traffic. Single LL messages from A find the cycle of the slot
       whose messages the window takes. A probe of the packer's held flag (``o_held`` of
       ``kd_pack_assembly``, read by hierarchical path in builds without ``KD_NETSIM``) gives the cycle
       of the take. ``CTRL.RETRAIN`` of A is then written at offsets of 0, -1, 1 and so on to 12 cycles
       from that cycle, twice over, until the flag is still high 16 cycles after ``o_link_up`` fell, so
       that the abort has stopped the message in the packer. Every lane then reads zero, and that
       retrain fails into a link-down
     - an abort holds the message, the flag is still high when the lanes go off and low after the
       link-down, the link-down comes no earlier than 16,384 cycles after ``o_link_up`` fell,
       ``CNT_LL_FLUSH`` of A moves by one and of B by none, the held message is never placed, and after
       link-up the fresh message with the same number gets exactly one verdict, a commit, and like
       every other message is delivered exactly once. A build without the probe fails the test
   * - ``x8_window_goodput``
     - X5: stream alone from A, 1,024-byte packets on four channels, 16 parity, no errors; x8 with no LL,
       with LL from A in 5% and in every cycle, then x16 with no LL
     - a measurement, as the specification gives no target: the goodput of each window and the data words
       per flit against the cost stated in ``interface.rst`` are printed; scoreboards clean, no replays
   * - ``ll_fc_stress``, ``ll_fc_stress_x8``
     - the final copy queue of ``kd_ll_join`` at x16 and at x8: saturated AXI and stream traffic both
       ways, 16 parity, four FEC switches between 16 and 8 parity under traffic. In the first half LL
       comes from both sides in 50% (x16) or 25% (x8) of the cycles, which leaves payload flits without a
       message for the spurious LL bits. The lane model aims one symbol at the LL positions of a quarter of the flits
       with a message (a message byte, the tag, the LL bit or a reserved descriptor bit, and at x8 the
       same in the window or its header length), sets the LL bit and a valid length in 20% of the
       payload flits without a message, and sends a slow flit (3 to t errors in both codewords) in 20%
       of the slots without errors, each followed by 2 to 6 fast flits (1 or 2 errors in each
       codeword). The second half has LL in every cycle, aimed faults in half the flits with a message
       and slow flits at 40%. Every error is correctable
     - the peak occupancy of the final copy queue of each joiner, per half, is printed from a probe of ``o_count``
       of ``u_fc_fifo`` (builds without ``KD_NETSIM``; a build without it fails), and its queue
       assertions hold. Every speculative copy at the pins gets exactly one verdict, every commit comes
       from a flit that passed with no correction in the copy's bytes, every message whose flit passed
       is delivered exactly once, ``CNT_CORRECTED`` equals the symbols the lane model corrupted, no
       replay, retrain or link-down, and final copies, hidden and spurious messages and slow-path
       verdicts all occur in each direction (at x8 also final copies and hidden messages of the window)
   * - ``ll_final_latency``, ``ll_final_latency_x8``, ``ll_final_latency_x8_p8``
     - LL latency while the receivers owe final copies, at x16 and x8 with 16 parity and at x8 with 8
       parity: saturated AXI and stream traffic both ways, LL from both sides in 15% of the cycles, lane
       skew of up to 3 cycles, and 1 to t symbol errors per codeword in half the flits, one of them in
       bytes 0 to 63 in half of those
     - the first beat of every speculative copy at most 14 cycles after the input handshake of its
       message, once ``PHY_DLY`` and the skew of the latest good lane are taken out (spares and the lanes
       unused at x8 included). The histogram, the worst case and the messages whose copy starts within
       two cycles of the end of a final copy are printed, and that group may not be empty. One verdict
       per copy, final copies in each direction, no replay
   * - ``x8_ll_full_packets``, ``x8_ll_full_packets_p16``
     - x8 with FEC off (or 16 parity), ``PHY_DLY=21`` with no skew, sideband delay 8, no errors. From
       link-up on, both adapters offer 1,024-byte stream packets on four channels and an LL message in
       every cycle for 20,000 cycles
     - every packet delivered whole, once and in order per channel, every accepted LL message placed and
       committed on its one copy with one verdict, no replay, retrain or link-down
   * - ``x8_ll_random_packets``
     - as ``x8_ll_full_packets`` at FEC off, with packets of 1 to 2,048 bytes and LL in 80% of the
       cycles. Seeds 29, 37 and 39 are listed as well, because they are the seeds of 1 to 40 on which
       ``a_plan_not_behind`` fired on the RTL of commit a7d0584
     - as ``x8_ll_full_packets``
   * - ``retrain_ll_offer``, ``retrain_ll_offer_x8``
     - 17 ``CTRL.RETRAIN`` writes on A at x16 and at x8, 16 parity, saturated stream traffic both ways,
       LL from B in 10% of the cycles. The test drives A's LL input itself: a one-cycle offer in the
       cycle after every lane of A carries training words, in the abort cycle (the first with
       ``o_link_up`` low, aimed from the write) and at offsets from 1 cycle after the abort to 9 cycles
       before the next flit, and offers in every cycle around the abort and from the first end word to
       40 cycles past the first flit. Between retrains A offers in 10% of the cycles
     - at both adapters, no handshake and ``o_ll_ready`` low from the abort until ``UP_EDGE`` (8) cycles
       before the first flit after training. Every message of A carries the next message number, and
       reaches B within 14 cycles and is delivered once, except one still held at the abort, which gets
       one verdict and is delivered at most once, and one taken at most 32 cycles before the abort and
       lost in a cut flit. ``STATUS`` reads link state 7 during the training, no link-down, and the
       offers after the training words and in the abort cycle and both kinds of run occur at least once
   * - ``fc_switch_x8_x16``, ``fc_switch_x16_x8``
     - final copies across width switches: 16 parity, LL offered in every cycle both ways, saturated
       bulk, and 1 to t corrections in each codeword of every flit in beat 0 and, at x8, in beat 2, so
       that every message owes a final copy. The bytes that decide whether a raw beat qualifies (byte 0,
       byte 5 and bytes 128 to 131 and 133) are left out, so every message keeps its speculative copy.
       Three round trips between x8 and x16, starting at x8 or at x16
     - LL latency at most 14 cycles, the LL monitor's pairing checks on the output beats, one verdict
       per speculative copy, every final copy and every message delivered exactly once, peak occupancy
       of the final copy queue printed and at most 8, no replay, retrain or link-down
   * - ``fc_hidden_x16``, ``fc_hidden_x8``
     - 16 parity, LL offered in every cycle both ways, saturated bulk, one symbol in message byte 0 of
       every flit (flit byte 8, and 136 at x8), and in every tenth flit the LL bit flipped (and at x8
       the window header length changed), for 12,000 cycles
     - peak occupancy of the final copy queue printed as in ``ll_fc_stress``, hidden messages occur,
       and the checks of ``fc_switch_x8_x16`` except the latency, which a hidden message cannot meet.
       With LL in every slot every flit carries a message, so the flipped bit only hides messages and
       no spurious copy occurs
   * - ``retrain_peer_align``
     - ``CTRL.RETRAIN`` of A written while A is up and B still aligns, at offsets of 0 to 35 cycles
       after A came up, in the first bring-up, in a bring-up after a link-down and in six retrains.
       B's READY is lost each time, so that B sends flits a resend period before A does.
       ``PHY_DLY=32``, LL offered in every cycle both ways, no bulk
     - no LL handshake unless the adapter has a flit start at its pins in the slot before or within 8
       cycles after it. Every accepted message is delivered once within 14 cycles, or its one copy
       gets one poison, or it has no copy and either reached the peer's pins while the peer's
       ``o_link_up`` was low or never reached the pins while the sender stopped its flits within 12
       cycles of the handshake
   * - ``bringup_ready_lost``
     - B's READY lost in the bring-up, so B sends flits and takes bulk for a resend period before A's
       transmitter starts, then a retrain of A with B's READY lost again. ``PHY_DLY=32``, saturated
       AXI and stream traffic, LL in 30% of the cycles
     - nothing lost, duplicated or reordered, no link-down
   * - ``bringup_ready_lost_a``
     - as ``bringup_ready_lost`` in the other direction: A's READY is lost, so A sends flits first, and
       the retrain is written on B
     - as ``bringup_ready_lost``, and also: the late adapter's first flit comes at least 256 cycles
       after the early one's, the early adapter took AXI requests and stream beats before it, the mode
       read in ``STATUS`` after the bring-up and after the retrain is the one asked for, and
       ``CNT_RETRAIN`` reads 0 on both adapters 3,000 cycles after the bring-up
   * - ``bringup_ready_lost_x8``
     - as ``bringup_ready_lost`` at x8 (``MODE_REQ`` width bit set before the bring-up), FEC off
     - as ``bringup_ready_lost_a``
   * - ``bringup_ready_lost_p8``, ``bringup_ready_lost_p16``
     - as ``bringup_ready_lost`` with 8 and with 16 parity, x16. FEC off is ``bringup_ready_lost``
       itself
     - as ``bringup_ready_lost_a``
   * - ``bringup_ready_lost_twice``
     - as ``bringup_ready_lost`` with B's READY lost twice in a row, in the bring-up and in the retrain,
       so A starts two resend periods after B and B's replay timer fires at least twice before that
     - as ``bringup_ready_lost_a`` with a lead of at least 768 cycles, and at least two replays at B's
       transmit pins before A's first flit. ``CNT_RETRAIN`` at 0 shows that B's replay limit asked for
       no retrain
   * - ``bringup_ready_lost_stream``
     - as ``bringup_ready_lost`` with stream traffic alone, no AXI and no LL
     - as ``bringup_ready_lost_a`` without the AXI request count
   * - ``bringup_ready_lost_storm``
     - as ``bringup_ready_lost`` at 16 parity and x16, with up to eight random symbols in every codeword
       (as ``fec16_storm``) from the bring-up on, for 4,000 cycles after both adapters are up, and no
       retrain. B's flits that reach A before A's first flit therefore carry corrected LL messages
     - every LL message whose flit was correctable is delivered exactly once, by a commit or by the
       final copy after its poison (the LL scoreboard), every bulk message once and in order,
       ``CNT_CRC_FAIL``, ``CNT_CORRECTED`` and ``CNT_LANE_ERR`` as injected, and no retrain or link-down.
       The test prints how many of B's messages came in flits whose last beat reached A before A's first
       flit left, and how many of those came as a final copy, and fails when either count is 0. The runner
       of ``make test`` (``scripts/run_tests.py``, without coverage) counts 80, 84 and 82 such messages on
       seeds 1 to 3, of which 67, 74 and 66 came as a final copy
   * - ``bringup_ready_lost_switch``
     - B's READY lost in the bring-up, ``PHY_DLY=32``, saturated AXI and stream traffic and LL in 30% of
       the cycles both ways, and a ``MODE_REQ`` write on B 0 to 100 cycles after B's first flit, while A
       still aligns. The seed picks the modes: 8 to 16 parity (seeds 1, 4, ...), 16 parity to FEC off
       (seeds 2, 5, ...) or 16 parity from x16 to x8 (seeds 3, 6, ...)
     - ``SWITCH_BUSY`` of B is set after the write. The switch then finishes on both adapters (``STATUS``
       shows the new mode both ways and no open switch, ``IRQ_STATUS`` bit 6 is set, and ``MODE_REQ`` reads
       the new mode on both), B's flits show one switch and A's at most one, there is no retrain or
       link-down, and every AXI request, stream packet and LL message is delivered exactly once and in
       order. The specification gives no outcome for a switch asked for while the peer still aligns. We
       assume the one that follows from the rules it gives for that state: a write in the align state
       opens a switch (``interface.rst``, switch busy), and the peer follows the control words of flits
       that it refuses (``link.rst``). No time is stated, so the test allows 20,000 cycles, and the
       payload gap is not checked, because B's payload is refused and resent until A's transmitter
       starts. In runs of ``scripts/run_tests.py`` (without coverage) on seeds 1 to 3 the first flit in the
       new mode leaves 188 to 496 cycles after A's first flit in both directions. The switch therefore runs
       once both transmitters have started, and this test does not reach a control flit that arrives
       ahead of the own link-up
   * - ``mode_req_in_switch``
     - a second ``MODE_REQ`` write while the adapter's own SWITCH request waits for its acknowledge
       (sideband delay 160 cycles), for another mode and for the same mode, from the leader and the
       follower, under saturated traffic
     - the outcome of the corner-case table: the first switch goes to the mode of the request on its
       way, then one more switch only for another mode, one SWITCH request per switch, ``SWITCH_BUSY``
       set from the first write until the last switch ends, ``MODE_REQ`` reads the final mode on both
       ends, no bulk loss, at most 256 cycles without payload
   * - ``switch_busy_write``
     - ``STATUS`` and ``IRQ_STATUS`` read back to back on both ends after a ``MODE_REQ`` write from either
       side, a write of the mode in use, and writes on both sides in one cycle
     - ``SWITCH_BUSY`` as the registers section of ``interface.rst`` states: set in the first read after
       the write (at the peer from the SWITCH acknowledge), cleared no earlier than 8 cycles before and
       no later than 32 cycles after both directions run in the new mode at the pins (a derived window),
       never set again, bit 6 first read after the fall; a write of the mode in use opens nothing; in a
       tie the follower's flag stays set through the leader's switch
   * - ``irq_down_align``
     - a link-down while one adapter is in the align state: its own ``LINK_EN`` cleared, the peer's
       cleared, the peer reset; and its own ``LINK_EN`` cleared in the train state
     - ``IRQ_STATUS`` bit 1 reads 1 from the second cycle of the drain state and ``o_irq`` follows, bit 0
       stays clear; no bit from the train state; the link comes back and traffic resumes
   * - ``axi_up_first_cycle``
     - ``LINK_EN`` cleared on either side under AXI traffic, every SLVERR answer ended, then an AW with
       its W beat and an AR presented on both adapters in the cycle of the first flit of the bring-up
     - each request is accepted or held, then carried to the peer and answered OKAY, the written bytes
       are in the peer's memory and the read data is checked end to end
   * - ``axi_up_first_held``
     - ``LINK_EN`` cleared on either side under AXI traffic; once the SLVERR answers of the link-down have
       ended, each adapter takes new requests while the link is down and its manager leaves their SLVERR
       answers waiting (reads, writes, both, or a full table of 32 reads) until 4 to 40 cycles after the
       first flit of the next bring-up, where an AW with its W beat and an AR are presented
     - in every direction with such a request still open the request of the first cycle is held until
       after the manager has started to take those answers; every request of the first cycle is then
       carried to the peer and answered OKAY, the written bytes are in the peer's memory and the read
       data is checked end to end; at least one AR and one AW held over the run
   * - ``switch_lost_early``
     - ``MODE_REQ`` written on both adapters in one cycle, four times with different modes, with the
       leader's SWITCH request lost on the sideband, so that the leader's refusal reaches the follower
       about 512 cycles before the request is sent again; ``STATUS`` and ``IRQ_STATUS`` read back to back
       on both ends
     - the refusal says lost to the leader and reaches the follower ahead of the leader's request; the
       follower sends no second request and accepts the leader's; one switch each way to the leader's
       mode; ``SWITCH_BUSY`` on both ends as in ``switch_busy_write``, so the follower's flag stays set from
       its write through the refusal until the leader's switch has finished; ``MODE_REQ`` reads the
       leader's mode on both ends
   * - ``repair_refused_up``
     - as ``repair_in_retrain`` with a sideband delay of 16 cycles, and ``CTRL.RETRAIN`` of A written so
       that its access phase falls 6 cycles before to 6 cycles after the cycle in which B's REPAIR is
       whole at A's pins, one case per offset; then offsets -4 to 1 again with A's RETRAIN lost on the
       sideband, so that B learns of the retrain from the lanes
     - the checks of ``repair_in_retrain`` in every case, with a clean window of 1,500 cycles; where an
       acknowledge with bit 2 set reaches B before B's ``o_link_up`` falls, LANE_STATUS of B shows no
       lane moved or retired, B sends no REPAIR before its retrain and, with the sideband intact, no
       RETRAIN of its own before A's RETRAIN reaches it; at least one case reaches that branch. With the
       sideband intact A sends its RETRAIN ahead of the refusal at every offset that is refused, so only
       the cases with the lost RETRAIN reach it
   * - ``repair_in_retrain``
     - one corrupted word per flit on one transmit lane of A at 8 parity, ``REPAIR_THRESH`` 300,
       sideband delay 160; a retrain by ``CTRL.RETRAIN`` of B as REPAIR leaves, of A as it arrives, of B
       as the acknowledge arrives, or by a slip of the lanes from A to B
     - the lane-repair rules of ``link.rst``: either the lane moved on an accepting acknowledge that came
       before the retrain and is now retired and read from a spare, or nothing moved or was retired; no
       REPAIR after the retrain; the spare B reads carries that logical lane at A's pins; no corrected
       symbol or failed flit in a clean window of 3,000 cycles; x16 kept, no link-down, nothing lost or
       duplicated
   * - ``wrr_return``
     - WRR weights 1, 2 and 4 on classes 0, 2 and 4, FEC off, AXI bursts of 256 bytes or more; stream
       channel 0 of A alone for 20,000 cycles, then AXI writes of A join it, then read data from A's
       memory joins both
     - a joining class is at A's pins within the service bound of ``interface.rst`` (2 + S flit slots),
       counted from its first handshake at the port, so the bridge and transmit pipelines count against
       it; over 30,000 cycles each class's share of the data words at A's pins lies within 0.9 to 1.1 of
       its weight share

Directed tests from the protocol models
---------------------------------------

The cases of ``protocol_model.rst`` run as top-level tests under their own names, in
``dv/tb/tb_tests_signoff.svh``. The lane model aims each fault at a flit by its header, so a case is placed
by flit, not by cycle. Where a case needs an event in one exact cycle of the transmitter, the test sweeps
the timing instead, as noted, and does not show that the exact cycle was reached.

.. list-table::
   :header-rows: 1

   * - test
     - case as run
     - pass condition
   * - ``retry_corrupt_idle``
     - FEC off at x8, nothing unacked, one idle flit from A to B fails
     - B sends exactly one NAK, naming the newest flit A sent; A starts no replay and ``CNT_REPLAY``
       stays 0
   * - ``retry_lost_nak``
     - one new payload flit from A fails, and the flit from B carrying the NAK fails too
     - one NAK in the episode; A replays once, by timeout, from the failed flit; ``CNT_REPLAY`` is 1
       and there is no retrain
   * - ``retry_full_window_wrap``
     - AXI and stream traffic from A; from sequence 1015 every flit from B to A fails for 100 slots,
       ``REPLAY_TIMEOUT`` 4,000
     - A fills its window across the wrap and stops, then resumes without a replay once acks return;
       ``CNT_BAD_ACK`` stays 0
   * - ``retry_ack_passes_pointer``
     - three payload flits at a time with ``REPLAY_TIMEOUT`` swept from 24 to 96 in steps of 4
     - at least one timeout replay; nothing lost or duplicated, no discarded ack, no retrain
   * - ``retry_ack_during_replay_read``
     - one payload flit at a time with ``REPLAY_TIMEOUT`` swept from 20 to 100 in steps of 1, so the ack
       meets the replay decision and its reads in some step
     - as above, with the RTL assertions on
   * - ``retry_abort_with_ack``
     - ``CTRL.RETRAIN`` on A at 16 parity under saturated traffic with LL, then again with every flit
       acked; the cycle of the retrain against the last ack is not aimed
     - no link-down, scoreboards clean; no replay after the retrain with every flit acked
   * - ``ll_replay_inserted``
     - eight payload flits without LL from A fail, and LL messages are offered in every cycle while
       they are replayed
     - at least one inserted LL flit, LL latency at most 14 cycles, scoreboards clean
   * - ``mode_all_controls_lost``
     - all four control flits from A fail in a switch from FEC off to 16 parity
     - the replay limit brings a retrain, both directions end at 16 parity, no link-down, nothing lost
   * - ``mode_drain_then_nak``
     - the first new payload flit A sends at 16 parity fails
     - a replay, the switch completes, scoreboards and the lane model's flit checks clean
   * - ``mode_retrain_in_drain``
     - every flit from B to A fails while A requests FEC off to 16 parity, and A retrains before its
       first control flit
     - no control flit in the drain, the link comes up and the switch completes at 16 parity, nothing
       lost
   * - ``mode_corrupt_between_controls``
     - four switches; in each, the second control flit from A and the next new payload flit fail
     - both ends switch, the receiver counts only the injected failures (``CNT_CRC_FAIL``)
   * - ``mode_retrain_before_ack``
     - B requests FEC off to 16 parity, its SWITCH acknowledge is lost, A switches and then retrains
     - the link comes up, the switch completes at 16 parity both ways, nothing lost
   * - ``mode_retrain_follower_done``
     - A requests 16 parity to FEC off, its SWITCH acknowledge is lost, B switches and then retrains
     - the link comes up at FEC off with the switch done, nothing lost

   * - ``mode_switch_request_cycle``
     - 36 switches from FEC off to 16 parity and back under saturated traffic from A; in each, the k-th
       new payload flit after the ``MODE_REQ`` write fails and the NAK for it is lost, with k swept from 6
       to 22 and the write moved by 0 to 3 cycles
     - every switch completes, no flit packed for 248 bytes is resent at 16 parity (lane model and
       ``a_replay_fits_mode``), nothing lost
   * - ``bringup_late_gap``
     - B's READY lost in the bring-up, ``PHY_DLY=32``, x16 with FEC off and ``REPLAY_TIMEOUT`` of B at
       1,024, so that no timeout replay comes first. Saturated AXI and stream traffic and LL in 30% of the
       cycles start 400 cycles after B's lost READY, so B's payload flits run back to back across A's
       first flit with B's window not yet full
     - every flit of B that reaches A's pins from 40 cycles before A's first flit to 8 cycles after it is
       a payload flit past sequence 0, or the case counts as not reached and the test fails. No header of
       A acks anything before A's first NAK, which acks 1023 and leaves A within 128 cycles of the first
       of those flits at or after A's start. B's first replayed flit is sequence 0 and leaves B within
       128 cycles of the NAK reaching it. ``CNT_REPLAY`` is 1 at B and 0 at A, no retrain, discarded ack
       or link-down, scoreboards clean
   * - ``bringup_late_full_window``
     - as ``bringup_late_gap``, with the traffic on from ``LINK_EN``, so that B sends its 64 new payload
       flits within about 290 cycles of its first flit and then idle flits only
     - B sends exactly 64 new payload flits before its first replay, the last of them reaches A more than
       40 cycles before A's first flit, and the first replayed flit reaches A more than 8 cycles after
       it, or the case counts as not reached. A sends no NAK and acks nothing until the replayed flit 0
       reaches it. The replay starts at sequence 0, at least 1,024 cycles after B's first flit and at most
       1,056 after its first payload flit. Counters and scoreboards as in ``bringup_late_gap``

``retry_nak_oldest_wrap`` runs as ``dr7_nak_wrap``, which holds a full window at the wrap through a long
channel instead of lost acks.

The two late bring-up tests are in ``dv/tb/tb_tests_bringup_late.svh``. They decode the headers at both
transmit pins. The ports show neither the cycle in which A's ``tx_en`` rises nor the flit that opens A's
error episode, so ``bringup_late_gap`` prints the range of sequence numbers that reach A's pins around its
first flit (18 to 30 on seeds 1 to 3) and requires every one of them to be a payload flit past sequence 0.
The sideband timing does not depend on the seed, so on seeds 1 to 3 B's first flit leaves at cycle 456
and A's at 884 in both tests, and only the traffic differs.

``retrain_ll_abort`` retrains four times under saturated traffic with LL in every other slot and passes
when the scoreboards are clean and at least one copy gets an aborted verdict. ``retrain_ll_abort_x8`` does
the same at x8, where a flit can carry a beat 0 copy and a window copy.

``ll_aimed_faults`` aims a correctable symbol at an LL byte, at the descriptor, at the LL bit of a flit
without LL, and a whole-flit fault, four of each in both directions at 16 parity, and passes when the
scoreboards are clean. It exists to reach the aimed-fault cover points.

Link-down, reset and restart
----------------------------

The scoreboards take a link-down from the link-down interrupt (``IRQ_STATUS`` bit 1), so that a retrain,
which lowers ``o_link_up`` as well, keeps every request strict. The link counts as down until the first
flit of the next bring-up leaves (``o_tx_flit_start``), because ``link_down`` falls when ``tx_en`` rises,
ahead of ``o_link_up``. A transfer taken in the 8 cycles before that flit, or in its cycle, may go either
way. While the link is down we check the outcomes of ``interface.rst``:

- Every AXI request outstanding at the subordinate ends with SLVERR: a write with one B after its last W
  beat, a read with ``len+1`` beats and RLAST on the last. A response may still be real for 16 cycles
  after the interrupt, which covers the interrupt register and a response already on its way out. Every
  cycle in which the manager stalls that channel (``bvalid`` or ``rvalid`` high with its ready low) adds a
  cycle to this window, because a response in the output stage at the link-down leaves first with its
  own answer. ``tb_top`` counts those answers against the depth of the stage (see the drain check
  below). Each
  such request must be answered before the first flit of the next bring-up, and one accepted while the
  link is down must never reach the peer.
- A stream packet in flight at the link-down reaches the peer whole, cut with ``tlast`` and ``tuser``, or
  not at all. A packet whose first beat is taken while the link is down is never delivered. The receiver
  cuts a packet in the cycle of its own link-down, before the interrupt, so a cut prefix is accepted when
  a link-down interrupt follows within 8 cycles.
- The manager port sends the W beats it still owes with WSTRB zero from its own link-down, which can come
  before the issuing side's interrupt marks the write as cut. The memory model therefore also accepts a
  zero-strobe beat when a link-down interrupt of its own side follows within 8 cycles or has come since
  that side's last link-up.
- ``tb_top`` checks the AXI drain bound of ``interface.rst`` at every link-down of every test, from the
  subordinate port and the adapter's ``link_down`` alone: the R beats and writes open at the end of the
  link-down cycle end within 2 cycles plus one per beat or write plus the cycles stalled by ``rready`` or
  ``bready``, no request is taken before they have ended, and ``link_down`` does not fall while one is
  open. After the link-down cycle at most two R beats and at most two B answers may carry an answer
  other than SLVERR, because only the output stage of each channel still holds the peer's answers, and
  each of them must leave before the first SLVERR answer of its channel. The run prints a
  ``RESULT axi_stage`` line per side with the most such answers after one link-down. No test lets the
  peer's memory answer SLVERR, so any other answer counts as the peer's. ``bridge_axi`` makes the drain
  bound check at every link-down of its random traffic.
- ``tb_top`` also follows every request taken at the subordinate port of both adapters, from the port
  and ``link_down`` alone (from reset until the first flit the link counts as down). A request taken while
  the link is down must end with SLVERR, a write with one B after its last W beat and a read with
  ``len+1`` beats and RLAST on the last. After link-up no AR is taken while such a read is open, and no AW
  while such a write is open, counted from the start of the cycle, so a request taken in the cycle of the
  last response also fails. A request taken while the link is up that gets SLVERR with no link-down since
  fails when the peer's memory model injects no errors. The run prints a ``RESULT axi_hold`` line per side
  with the requests taken while down, the link-ups with some still open, and the longest hold.
- Every speculative LL copy gets exactly one verdict, checked per receive index at the output pins
  alone. Around a link drop a copy may be aborted (reason 3) instead of getting its normal verdict, a
  copy from a flit cut at the transmit pins is poisoned, and commit stays tied to a clean flit.
- ``o_ll_ready`` stays low from reset until the first flit.
- Everything accepted after link-up is delivered exactly once, in order.

Concurrent assertions in ``tb_top`` check on both adapters that every ready and valid output is low
while ``i_rst_n`` is low and in the first cycle after it rises, from the second cycle of the run (before
the first clock edge the registers hold their random initial state).

The specification states no bound on the time to detect a peer restart or a cleared ``LINK_EN``, or on
the answer to a NAK, nor the longest payload gap in recovery from errors.
The tests check these bounds, derived from the rules that are stated:

.. list-table::
   :header-rows: 1

   * - event
     - derived bound
   * - peer restart, from the peer's ``LINK_EN`` write to the link-down interrupt
     - 512 cycles (one PARAM resend) plus the sideband delay plus 64
   * - ``LINK_EN`` cleared, to the link-down interrupt of the same side
     - 64 cycles
   * - the peer's link-down after that
     - the sideband delay plus 64 cycles (one DOWN message)
   * - lost flit alignment at 16 parity, to the retrain
     - 8 flit slots plus 40 cycles for the decoder plus 64
   * - lost flit alignment with FEC off, to the retrain
     - 256 flit slots plus 44 cycles (``link.rst``) plus 64
   * - a valid NAK at the transmitter's pins, to the first flit of its replay
     - 128 cycles
   * - recovery from injected errors, payload gap
     - ``REPLAY_TIMEOUT`` plus four channel delays plus 64

The NAK check runs in the test lines that add ``+NAK_CHECK`` (``replay_goodput.nak``,
``mode_switch_replay.nak``, ``dr7_nak_wrap.nak`` and ``hdr_corrupt.nak``). A replay answers a NAK when its
first flit is any flit from the one after the NAK's ack to the one after the latest ack that has reached the
transmitter's pins (``link.rst``), and a later ack that reaches the newest flit before the replay starts
makes the NAK void.

Coverage
--------

``make test`` builds every testbench once with line and covergroup coverage on (Verilator
``--coverage-line --coverage-user``) and each run writes its own coverage file. ``make coverage`` then merges
the files of the last full ``make test`` run with ``verilator_coverage``, so nothing is built or run twice. It
fails when that run is missing, when a test that passed left no file, or when a figure is below its target.
A test that failed leaves no file, and the report names it.

Line and branch figures count the files under ``rtl/`` only, never the testbenches, and are taken by
``lcov`` from the merged data. Verilator counts a branch for each arm of an ``if`` or ``case`` and each block
of a line. The target is 90% of lines and 90% of branches. Exclusions are listed in
``dv/coverage_waivers.txt``, one per line, as a kind (``file`` or ``lines``), a pattern and the reason, and
the report prints each of them.

The cover points of the test plan are covergroups in ``dv/tb/tb_cover.svh``, which ``tb_top`` includes.
Verilator's ``get_coverage()`` returns 0, so ``make coverage`` reads the bins from the coverage data and
names every bin that no run hit. Any missed bin fails the target.

.. list-table::
   :header-rows: 1

   * - covergroup
     - sampled on
     - bins
   * - ``kd_cg_flit``
     - beat 0 of every transmitted flit
     - FEC mode, width and their cross; flit type idle and payload, each with and without LL, and
       control. A control flit holds its control segment at word 1, so it never carries LL, and
       ``tb_cover.svh`` reports one that does as an error instead of counting a bin for it
   * - ``kd_cg_decoder``
     - every decoder status
     - clean in each mode; 1 or 2 errors (fast path), more than 4 (slow path) and uncorrectable at 8 and
       16 parity
   * - ``kd_cg_verdict``
     - the LL output ports
     - verdict reasons commit, corrected, bad and aborted; a final copy; a hidden message
   * - ``kd_cg_lane_error``
     - the lane model
     - random symbols, bursts, uncorrectable flits, stuck lane, skew, reversal, sideband corruption, and each
       aimed fault (fail, header, whole flit, beat 0, LL-present bit, descriptor)
   * - ``kd_cg_corner``
     - the retry controller, link events and the ports
     - a NAK for the oldest flit while the window spans the sequence wrap, an LL flit resent by a replay, a
       replay while a mode switch runs, a spare lane brought in while the link is up, an aimed header fault,
       a timeout replay; a replay by NAK, a NAK during a replay, a full window across the wrap, mode
       switches to more and to less slot space, both width switches, retrain, link-down, SLVERR and a cut
       stream packet

Bursts, stuck lanes, skew, reversal, random symbols and sideband corruption are sampled from the lane model
at the end of a run, as enabled faults in a run that carried flits, because the lane model keeps no record
per fault. A decoder status with 3 or 4 errors can take either path and is not sampled. Spurious LL
messages (an LL-present bit set by an error) have no bin yet.

Protocol models
---------------

``make model`` runs the Murphi models of ``protocol_model.rst`` with rumur. It runs outside CI.

Mutants
-------

Thirty one-line RTL faults are drawn by ``scripts/mutants.py`` with ``shuf`` across the units, half in
control logic, each with an operator from a fixed list, and kept in ``dv/mutants/mutants.tsv`` as old text,
new text and the test that catches it. They are deliberate test bugs and are applied to a copy of the tree,
never to the product. When the line of a row leaves the RTL, the row leaves the table and a new row is
drawn under the next free number, so the numbers run to 34 with gaps. Every unit is named in ``dv/mutants/enabled.list``, so ``make mutants`` and CI run all
30 rows. The copies are built and run side by side (``MUTANT_JOBS`` copies at once, each with
``MUTANT_BUILD_JOBS`` C++ build jobs). Each copy runs its row's test with no known-failure list.

A row is killed when its test fails. A build error (NOBUILD) or a wall-clock time-out (TIMEOUT) is not a kill
and fails the run, while the testbench's cycle watchdog is a kill. A row whose old text is no longer in its
file is reported as GONE and fails the run, because the row must leave the table and a new row must be
drawn. The runner also fails when more than two survivors are waived.

A survivor gets a new test, or is proved equivalent, or is waived with a reason in the table's last column.
There are two kinds of proof:

- ``scripts/mutants.py equiv`` runs eqy on the mutated module against the original, Yosys ``sat`` first and
  SymbiYosys for the rest.
- ``scripts/mutants.py prove <id> <sby> ...`` runs SymbiYosys harnesses from ``dv/mutants/proofs/``. The
  runner writes the mutated copy of the row's file into a copy of ``rtl/`` in ``build/mutants/sby<id>/``,
  with the module renamed ``<module>_mutant``, so a harness can instantiate the original and the copy side
  by side. Each task of the named ``.sby`` files runs as its own ``sby`` process, two at a time, and has
  30 minutes. Every task must pass, and a prove task must also end in a full proof. These harnesses are
  not part of ``make formal``, because they need the copy.

A waiver text that starts with "equivalent" and names the proof command, followed by "(eqy)" or "(sby)", is
a proof, not a waiver. ``make mutants`` runs that command again for every such row that survives its test,
and the row fails when the proof does not close.

- Mutant 10 (a replication width in ``kd_ll_port``), mutant 16 (one more pass of a loop in
  ``kd_credit_report``), mutant 26 (one more pass of the lane loop in ``kd_lane_err``, for lane 16, whose
  4-bit lane number truncates to 0, adding to a count that does not exist) and mutant 30 (``setup`` in
  ``kd_regs``, which feeds only an assertion) are proved equivalent by eqy. The proof of row 26 spends most
  of its time in SymbiYosys on the 18 per-lane count partitions. It took about 27 minutes with three eqy
  jobs when it was first run, and its row now asks for six (``known_issues.rst`` gives that time).
- Mutant 21 (a BM stage, ``kd_rs_bm_stage``, that loads its state whenever the tag in its input mux is
  active) is proved equivalent at the ``kd_rs_dec`` boundary by two SymbiYosys proofs, described in
  ``formal.rst``. One shows that four original and four mutated stages, chained as in ``kd_rs_bm``, give
  the same valid and tag, and the same state for every active codeword. The other shows that the Chien
  and Forney stages give the same verdicts when their input differs only for inactive codewords. Both
  proofs together took about 9 minutes, one task at a time.
- Mutant 3 (in ``kd_rs_enc``) is waived. It changes only parity symbols 8 to 15 in the 8-parity and FEC-off
  modes, which ``kd_tx_fec`` never writes into the flit.
- Mutant 28 (all-ones payload in DOWN and READY) is killed by ``lane_train_switch``, which checks that every
  sideband message leaves with zero in the payload bits its type does not define, as ``link.rst`` states.
- Mutant 33 (a strict compare turned into less-or-equal in the minimum of queued words and credit words in
  ``kd_pack_offer``) is proved equivalent by eqy, because both arms give the same value when the two are
  equal.

We ran every row with ``scripts/mutants.py run --unit <unit>`` on the merged design. Row 15 of the packer left
the table because the packer rewrite removed its line, and row 31 was drawn in its place. Row 19 now names
``formal_retry_timer``, which kills it, and row 31 named ``link_tx_packer``, which killed it once the WRR turn
moved to the next class with words on offer. The rows of ``kd_train`` and ``kd_flit_packer`` ran again after
the new checks (27, 28, 14 and 31 killed, 16 proved again). The lane rows were run again on the current
alignment rule of ``kd_lane_err``, with the same outcome. The rows of ``kd_rs_dec`` ran again with the proof
of row 21 (20, 22 and 23 killed, 21 proved). After the runner learned the SymbiYosys proofs, rows 10, 16 and
30 were proved again through its proof path, and row 26 with ``scripts/mutants.py equiv`` and two eqy jobs in
839 seconds.

Three rows later left the table when their lines left the RTL, and a row was drawn with ``scripts/mutants.py
draw`` in place of each:

- Row 12 named a line of ``kd_rx_unpack`` that moved into ``kd_rx_order`` with the in-order flit decisions.
  Row 32 (``kd_rx_order``, against ``link_rx_random``) replaced it and is killed.
- Row 31 named the quantum line of the WRR turn, which the WRR change rewrote. Row 33 (``kd_pack_offer``,
  against ``link_tx_wrr``) replaced it and is proved equivalent.
- Row 13 named a loop over the fragment steps of ``kd_rx_msgbuf``, which the line plan removed. It had been
  waived. Row 34 (``kd_ll_join``, ``o_idle``, against ``link_rx_random``) was drawn in its place with
  ``scripts/mutants.py draw --count 1`` over the files of ``rtl/link_rx``. ``scripts/mutants.py run --unit
  kd_link_rx`` on the design with the line plan killed rows 11, 32 and 34.

The split of ``kd_rs_bm`` moved row 21 into ``kd_rs_bm_stage``, and its two proofs passed again in
``scripts/mutants.py run --unit kd_rs_dec`` on that RTL (run times in ``formal.rst``). The outcome of rows
20, 22 and 23 in that run is not recorded here, and their files did not change in the split. The split of
``kd_flit_packer`` did not touch the files of rows 14, 16 and 33, and no run of the packer rows after it is
recorded.

The table below is the result of ``make mutants`` in ``.ci/run`` on a clean clone of commit b188e6e (2,080
seconds on 8 cores shared with layouts). Rows 20, 22 and 23 were killed, row 21 proved again, and rows 14,
16 and 33 of the packer gave the outcomes below after its split.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
     - count
   * - killed
     - 1, 2, 4 to 9, 11, 14, 17 to 20, 22 to 25, 27 to 29, 32 and 34
     - 23
   * - proved equivalent
     - 10, 16, 21, 26, 30 and 33
     - 6
   * - waived
     - 3
     - 1
   * - open
     -
     - 0

Rows 12, 13, 15 and 31 have left the table.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs described in ``formal.rst`` in CI; each property also runs as
concurrent SVA in a Verilator test (``formal_*`` in ``dv/tests.list``).

Tests on a netlist
------------------

``make netsim UNIT=<module> TEST=<test>[,<test>] SEED=n`` runs tests of ``dv/tests.list`` under Verilator
with the netlist of ``make synth UNIT=<module>`` in place of the unit's RTL. It synthesizes the unit first
when that netlist is missing, and the environment variable ``KD_NETLIST`` points it at another netlist. It runs outside CI, because
synthesis alone takes minutes for a small unit and much longer for the decoder or the whole design.

The build of each test starts from the test's own file list. ``syn/netsim.py`` takes out every RTL file
that defines a module of the netlist, adds the netlist, the cell models and the macro models of
``syn/gatesim_macros.v``, and defines ``KD_NETSIM``. It fails when the unit's own file is not in the list, so
a test that does not contain the unit cannot pass as a netlist run. The test then runs as in ``make test``,
with the same flags and pass rule, from random initial state, and with no known-failure list. A failing
test, a failed build, a missing netlist or a missing model fails the target.

The run has no delays. It checks the mapped logic, the macros and reset, not timing. The Verilator build
is slow on a netlist. With two or three C++ jobs on a loaded machine it took 11 minutes for ``kd_tx_fec``,
34 minutes for ``kd_rs_dec`` and 5 to 22 minutes for ``tb_top`` with one unit's netlist.
``NETSIM_BLOCKS=<cells>`` builds every netlist module of at least that many cells as a Verilator library of
its own, which the test build links (``implementation.rst``).

To see that a run reads the netlist, we changed one ``XOR2x2`` cell of the ``CNT_CORRECTED`` counter into
``XNOR2x2`` in a copy of the ``kd_regs`` netlist, as a deliberate test bug, and passed the copy with
``KD_NETLIST``. ``regs_apb`` failed on it with two wrong reads of ``CNT_CORRECTED`` (bit 24 set).

Cell models
~~~~~~~~~~~

``build/cells/gatesim_cells.v`` holds a model of each ASAP7 RVT standard cell that synthesis can use. It is
generated by ``syn/gatesim_cells.py`` from the cell functions in the Liberty files of the flow whenever
``make netsim`` finds it missing, and is not committed, because it is derived from PDK files. Flip-flops
become ``always_ff`` processes, latches and the state table of the clock gates become ``always_latch``, and every output is an ``assign`` of its function. The flip-flop models of the PDK
reach their state only through the delayed signals of ``$setuphold``, which Verilator ignores, so they cannot
be used.

``make gatesim_cells`` writes the file and compares each model with the PDK's own Verilog model in
Icarus: every input combination of a combinational cell, and 4,000 steps of a sequential cell in which one
input changes per step, so that a clock edge never meets a data change. All 201 models match.
``DFFASRHQNx1`` (asynchronous clear and preset) has no model. One edge-triggered process cannot see one of
its two controls released while the other is still asserted, and the check showed that case failing. A
netlist that uses the cell fails to build. Our netlists use synchronous reset and contain none.

What a netlist run leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The assertions of the unit's RTL are not in the netlist, so only the testbench's own checks run on it.
- A testbench that reaches into the unit by hierarchical name cannot build on a netlist. ``tb_regs`` forces
  ``cnt_r`` and ``lane_cnt_r`` to start two counters just below saturation. That step is left out under
  ``KD_NETSIM``, so the netlist run does not check that ``CNT_CORRECTED`` and ``CNT_LANE_ERR[4]`` saturate at
  all ones. Every other step of ``regs_apb`` runs.
- ``tb_top`` reaches into ``u_link_tx``, ``u_link_rx``, ``u_rs_dec`` and wires of ``kd_adapter`` by name for
  its credit loop probes, drain and hold checks, the LL probes of ``ll_held_down_x8`` and
  ``ll_fc_stress`` and part of its cover points. Those references sit under
  ``ifndef KD_NETSIM`` and are left out of every netlist build (``implementation.rst``). ``e2e_basic``,
  ``fec16_storm.req``, ``mode_walk.req`` and ``ll_cut`` are the top-level tests that have run on the netlist
  of the whole design. ``make netsim UNIT=kd_tx_fec TEST=e2e_basic`` puts the ``kd_tx_fec`` netlist into
  both adapters.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit (cells)
     - test
     - seeds
     - result
   * - ``kd_regs`` (6,333)
     - ``regs_apb``
     - 1, 2, 3
     - pass
   * - ``kd_tx_fec`` (39,828)
     - ``fec_tx``
     - 1, 2, 3
     - pass
   * - ``kd_tx_fec`` (39,828), three hierarchical blocks (``NETSIM_BLOCKS=5000`` in its earlier form,
       Verilator ``--hierarchical``)
     - ``fec_tx``
     - 1
     - pass
   * - ``kd_tx_fec`` (39,828), three block libraries (``NETSIM_BLOCKS=5000``)
     - ``fec_tx``
     - 1
     - pass
   * - ``kd_link_tx`` (234,068), 13 block libraries, in both adapters of ``tb_top``
     - ``e2e_basic``
     - 1
     - pass, 22,360 cycles
   * - ``kd_adapter`` (1,048,640), 55 block libraries, in both adapters
     - ``e2e_basic``
     - 1
     - pass, 22,360 cycles, netlist of commit 7eb534c
   * - ``kd_adapter`` in both adapters
     - ``fec16_storm.req``, ``mode_walk.req``, ``ll_cut``
     - 3 (``PHY_DLY=32``), 5, 11
     - pass, verdicts within 10 and 24 cycles, switch gap 48 cycles, LL latency 13 cycles, as on the RTL
   * - ``kd_rs_dec`` (208,160, 14 register files)
     - ``rs_dec_rand``
     - 1, 2
     - pass, 1,978 and 1,987 flits, worst status latency 5 cycles on the fast path and 19 on the slow path
   * - ``kd_rs_dec``
     - ``rs_dec_directed``, ``rs_dec_reset``
     - 1
     - pass, with the same latencies, last beat in to last beat out 26 cycles
   * - ``kd_tx_fec`` (39,828) in both adapters of ``tb_top``
     - ``e2e_basic``
     - 1, 2, 3
     - pass
   * - ``kd_tx_fec`` in both adapters
     - ``fec16_storm.req``
     - 3, ``PHY_DLY=32``
     - pass, verdicts within 10 and 24 cycles, the figures the README gives for the RTL
   * - ``kd_tx_fec`` in both adapters
     - ``mode_walk.req``
     - 5
     - pass, longest switch gap 48 cycles, the figure the README gives for the RTL
   * - ``kd_regs`` in both adapters
     - ``e2e_basic``, ``mode_walk.req``
     - 1, 5
     - pass, longest switch gap 48 cycles
   * - ``kd_rs_flitbuf`` (12,880, falling-edge write launch of commit 9b41ef4) in ``kd_rs_dec``
     - ``rs_dec_directed``, ``rs_dec_rand``, ``rs_dec_reset``
     - 1
     - pass
   * - ``kd_rs_flitbuf`` in ``kd_rs_dec``
     - ``rs_dec_switch``
     - 1
     - fail, the same five late CRC terms as the RTL of commit 9b41ef4, where the test was still a listed
       known failure. The RTL now keeps a cycle free after a two-pass status (commit 45a2fe0) and passes
       the test, and this netlist run was not repeated on it

Continuous integration
----------------------

``.ci/run`` installs what it uses (``lcov`` with apt, galois, reedsolo and numpy with pip), checks that
every tool is on the path, and runs six targets. ``make lint``, ``make elab`` and ``make formal`` use few
cores, so they run one after another beside ``make test``. ``make coverage`` and ``make mutants`` follow the
tests. A target's output goes to ``build/ci_<target>.log``, and the run ends with the time of each target
and the count of passed and failed checks. A failing target fails the run.

``make test`` builds each distinct testbench once before any test runs, the top level first, with
``BUILD_JOBS`` C++ jobs per build, and every top-level test shares that one binary. The top-level tests
then start first because they run longest.
