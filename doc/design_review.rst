Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and got only the requirements
and the plan. They worked concrete cases through it and reported faults they could show. A second review of
the plan added cases R1 to R5, the protocol models added the cases marked M, and top-level runs and
reasoning about link-down and resets added the cases marked L. The change from per-sequence repeat marks
to LL message numbers had a review of its own, whose cases are marked N. The table keeps each
failing case, its severity, the fix now in the specification, and the test or run that covers it. Whether a
covering test passes today is in ``known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A flit with stream data in words 1 to 15 and no LL is NAKed. The replay rebuilt those words as LL or
       null, losing 56 bytes and parsing word 16 as a segment header.
     - high
     - A replay entry keeps the whole bulk area and an LL flag. Bulk in words 1 to 15 is resent as stored,
       and a waiting LL message rides an inserted idle flit. The replay buffer is 1R1W, because the first
       replay read can meet the last write.
     - ``dr1_replay_bulk_w1``, ``link_tx_retry``
   * - DR2
     - An error in the LL descriptor gives the speculative copy tag 13 while the corrected tag is 5. The
       verdict for 5 hits an older message and copy 13 never gets one. A flipped LL bit gives a copy without
       a verdict or a verdict without a copy.
     - high
     - Every copy carries its raw tag and a 4-bit receive index, and its one verdict echoes both. The final
       copy carries the corrected tag and the same index. Hidden and spurious messages have defined single
       verdicts.
     - ``fec16_storm``, ``link_rx_unpack``, ``bridge_ll``
   * - DR3
     - A slow-path flit delays the verdict of the fast-path flit behind it to 24 cycles.
     - high
     - Statuses and LL verdicts leave per flit as soon as they are known, out of order. Bulk, sequence
       checks, acks and credits stay in order.
     - ``rs_dec_directed``, ``fec16_storm``
   * - DR4
     - Stream only, 16 parity, every codeword on the slow path, 32 cycles of channel delay: a credit loop of
       about 167 cycles gives 90.8% goodput from 8 KiB.
     - high
     - A 28-cycle internal slow-path budget, credit taken at placement, and a 150-cycle credit loop budget.
     - ``stream_goodput``
   * - DR5
     - Two LL messages accepted on consecutive cycles: the second waits a full extra slot, 16 to 17 cycles.
     - high
     - One holding register, ready low until beat 0 takes the message, one LL message per flit slot.
     - ``ll_cut``, ``dr5_ll_b2b``
   * - DR6
     - The header carrying the last credit report of an exhausted stream class fails its CRC. Nothing is
       unreported afterwards, so the class is never reported again and the sender waits forever.
     - high
     - Round-robin refresh of every class when none has unreported units, and at least every eighth
       header.
     - ``dr6_lost_credit``, ``link_tx_packer``
   * - DR7
     - With 64 flits outstanding valid acks span 65 values. A 64-value window discards the ack after a full
       buffer, or every NAK naming the last acked flit.
     - high
     - Ack validity (a - last_acked) mod 1024 <= (newest_sent - last_acked) mod 1024, and a NAK naming
       last_acked is valid. The message model covers a full window across the wrap.
     - ``make model`` (retry_link, retry_link_valid_w), ``dr7_nak_wrap``, ``link_tx_retry``
   * - DR8
     - 16 parity with three or more errors per codeword: the receiver would switch before the first control
       flit's verdict, on unchecked counts, and control flits did not name the target mode.
     - high
     - Control flits name the target mode and the slots left. The receiver acts only on a control flit whose
       CRC passed. A retrain resumes in the mode last agreed.
     - ``mode_walk``, ``make model`` (mode_switch with all four control flits lost)
   * - DR9
     - A step from 16 to 8 parity with flits unacked: a flit replayed after the switch has stale CRC and
       parity words inside the new bulk area, parsed as segments.
     - high
     - A replay pads from the stored end to the current bulk end with a null segment.
     - ``mode_switch_replay``, ``link_tx_retry``
   * - DR10
     - The header fields left 5 bits of credit count, forcing 265-byte credit units.
     - medium
     - The ack carries 7 bits, resolved against the 65-value window, and the credit count has 8 bits.
     - ``link_tx_retry`` (ack expansion at every window position), ``make model``
   * - DR11
     - At x8 the flit slot is 8 cycles and beat 0 takes two, so LL latency is about 17 to 18 cycles.
     - medium
     - The 14-cycle figure stays. x8 is measured and listed as a known miss.
     - ``ll_cut`` at x8 (``mode_walk`` reports it); ``known_issues.rst``
   * - R1
     - A retrain during a switch to a smaller slot space came up in the new mode and replayed stored flits
       packed for the old, larger space, truncating them under the CRC.
     - high
     - While a switch is unfinished in either direction, a retrain brings the link up in the mode with the
       larger slot space and the switch runs again.
     - ``make model`` (mode-switch model), ``mode_switch_replay``
   * - R2
     - Backlogged 4-byte stream packets: one flit carries 27 packets of one channel, needing 27 buffer line
       writes in four cycles against one write per cycle.
     - high
     - The packer writes at most four lines per class per flit and puts at most two fragments of one class in
       a beat, and each receive buffer has a write queue that takes up to three lines per cycle.
     - ``link_tx_packer``, ``link_rx_msgbuf``
   * - R3
     - Continuous LL traffic during a replay of a flit with bulk in words 1 to 15: every slot inserts an LL
       flit and the stored flit is never sent.
     - high
     - The stored flit is always sent straight after one inserted LL flit, and LL ready is held low while
       the next slot is reserved for it.
     - ``link_tx_retry``, ``dr1_replay_bulk_w1``
   * - R4
     - Link-up in the middle of an input packet delivered its tail as a complete packet.
     - medium
     - After link-up a channel that was in the middle of a packet discards until its TLAST.
     - ``bridge_stream``, ``link_down_up``
   * - R5
     - Three control flits lost to a burst, the fourth on the slow path: its verdict came 11 cycles after
       the switch.
     - high
     - The countdown is sized for the fourth control flit's worst-case verdict including the wait for flit
       order: slots left 24, 23, 22, 21.
     - ``mode_walk``, ``make model``
   * - M1
     - A timeout starts a replay, and the ack for the replayed flit arrives before it leaves. The replay reads
       a freed entry from a pointer outside the unacked range.
     - high
     - An ack that reaches or passes the replay pointer moves it to the flit after the ack, or ends the
       replay.
     - ``make model`` (retry_link), ``link_tx_retry``
   * - M2
     - A retrain between the switch agreement and the transmitter's last old-mode slot comes up in the new,
       smaller mode and replays a flit packed for the larger one.
     - high
     - Such a retrain comes up in the larger mode and reruns the switch; the retrain exchange carries each
       transmitter's switch progress.
     - ``make model`` (mode_switch), ``mode_switch_replay``
   * - M3
     - The receiver counts only CRC-good flits towards the switch, so control flits disagree on the switch
       slot.
     - high
     - Every flit slot counts, good or not.
     - ``make model`` (mode_switch), ``mode_walk``
   * - M4
     - All four control flits lost and no retrain from the replay limit: the link never recovers. The same
       after a lost NAK, where only timeouts fire.
     - high
     - The replay limit counts timeout replays as well as NAK replays and leads to a retrain.
     - ``make model`` (mode_switch), ``lost_ack_timeout``
   * - M5
     - LL ready high in the slot reserved for a stored flit, or no reserved slot at all: an accepted LL
       message waits two slots, or continuous LL traffic stops the replay.
     - high
     - LL ready is low while the next slot is reserved, and at most one inserted LL flit precedes each stored
       flit with bulk in words 1 to 15.
     - ``make model`` (replay_ll), ``link_tx_retry``
   * - M6
     - A switch request to less slot space arrives in the cycle in which the packer decides a new flit
       packed for the larger space. The drain waited only for the flit before it, so when that flit and its
       NAK were lost, it was replayed after the switch in the smaller mode.
     - high
     - The drain also covers a flit decided in the request cycle.
     - ``make model`` (retry_pipe); the directed test ``mode_switch_request_cycle`` is not written yet
   * - M7
     - A accepts B's switch to less slot space and finishes its countdown before B hears the acknowledge.
       If each adapter reported only its transmitter's progress, a retrain would come up in the new mode
       and B would replay a flit packed for the larger space in it.
     - high
     - The switch-unfinished bit of an adapter covers its receiver as well as its transmitter.
     - ``make model`` (mode_retrain)
   * - L1
     - With FEC off, a replayed flit is corrupted again after its NAK. The receiver sends one NAK per error
       episode, so only the 1,024-cycle replay timer recovers, and payload stops for about 740 cycles
       (``mode_walk`` at seed 5).
     - medium
     - The replay timer resets to 384 cycles, about two and a half round trips, and the specification
       states the recovery gap as ``REPLAY_TIMEOUT`` plus 32 cycles per loss that a NAK cannot report.
     - ``mode_walk.req`` (reports switch and recovery gaps apart), ``regs_apb``
   * - L2
     - The peer is held in reset and its sideband is quiet, so no PARAM arrives. The specification gave no
       bound on how soon the other adapter takes its link down.
     - medium
     - Both ends send ALIVE on an idle sideband, and 2,048 cycles without a good sideband message take the
       link down.
     - ``lane_train_peer_reset``, ``peer_restart``
   * - L3
     - Flit alignment is lost with FEC off. Only uncorrectable statuses counted, so the loss was found only
       through the replay limit.
     - medium
     - 256 flits in a row that are uncorrectable or fail their CRC after correction end the alignment, beside
       the run of 8 uncorrectable flits, so the loss is found in every FEC mode within the bound of
       ``link.rst``. The long run leaves shorter error bursts to the replay. The broken message structure
       seen after retrains under an earlier 8-flit version of the rule came from the testbench, which did
       not follow a payload flit cut by the abort into its resend.
     - ``lane_train_align_lost_off``, ``lane_train_align_lost_p16``, ``retrain_replay``,
       ``retrain_replay_p8``; ``align_lost_fec0`` and ``align_lost_fec16`` are listed as known failures for
       their LL checks
   * - L4
     - A link-down in the middle of a message left its start sent and its rest queued. After link-up the
       rest would leave without its start.
     - high
     - The transmit class queues drop everything while the link is down, partly sent messages included,
       and the planner restarts from its reset state.
     - ``link_down_up``, ``reset_a_mid_traffic``, ``formal_tx_msgq``, ``link_tx_retry``
   * - L5
     - At link-down the LL port gave pending copies their aborted verdict after a fixed 64 cycles, and a
       receiver verdict arriving later was dropped.
     - medium
     - The LL port sweeps pending copies only when the decoder and the receive link layer report idle, and
       passes on every receiver verdict.
     - ``bridge_ll``, ``formal_ll_join``
   * - N1
     - 8 parity. An idle flit with LL tag 0x25 is read twice after a whole-slot slip. The first read has five
       errors and takes the slow path, the second is clean and commits first. Two copies with tag 0x25 are
       open when the commit arrives, and a consumer that matches by tag commits the wrong one. A byte-4
       error that turns another message's tag into 0x25 gives the same state without a slip.
     - high
     - No change of the rule. Every verdict already names its copy by the 4-bit receive index, and
       ``interface.rst`` now says that the index, not the tag, identifies a copy and that tags need not be
       unique.
     - ``ll_slot_slip``, ``fec16_storm``, ``link_rx_repeat`` (slow first read overtaken, payload and idle)
   * - N2
     - H = 1000 and every LL flit fails for 32,767 messages. Under a rule that takes a number more than
       2^15 behind as a repeat, the next clean message 33768 and the 32,768 after it are aborted without
       an error being reported.
     - medium
     - A number 32 or more behind H is new and restarts the window there. A true repeat lies at most 16
       behind H, so a fresh message is taken for a repeat only after more than 65,504 lost numbers.
     - ``link_rx_ll_number``, ``formal_ll_join`` (``c_restart_behind``), model copy
       ``replay_ll_far_behind_repeat``
   * - N3
     - The copy filter now ignores bits [31:16], so a correctable error that sets the LL bit of a flit
       without LL would make a copy far more often if word 1 were free bulk.
     - low
     - No change. Word 1 of a flit without LL is always a segment header, whose bits [31:16] are zero, so
       the old and the new filter accept the same words there. A spurious copy is poisoned with reason 1
       or 2 and counted as an LL poison.
     - ``link_rx_ll``, ``bridge_ll``
   * - N4
     - Statuses of flits seven slots apart finish in one cycle, one on the slow and one on the fast path.
       If both reads of a flit read twice were checked against the same window, both would be delivered.
     - medium
     - At most one verdict per cycle, and the window is read and written in the cycle of the verdict, so
       each check sees the one before. The verdict still leaves in the cycle of its CRC term.
     - ``link_rx_ll_reorder``, model copy ``replay_ll_window_short``
   * - N5
     - The transmitter restarts its counter at 0 while the receiver keeps H = 10000. Every message up to
       number 10000 would be aborted.
     - medium
     - Link-up clears the counter and the window at both ends, the same event that restarts sequence
       numbers, and a retrain keeps both. With N2 a disagreement loses at most 32 messages.
     - ``link_rx_ll_number`` (window after link-up), ``link_down_up``, ``retrain_replay_ll``,
       ``link_tx_ll_number`` (transmit counter from 0 after each link-up, kept through retrains)
   * - N6
     - The number lies in bytes 6 and 7, and a correction there must be known at the verdict, before the
       corrected beat 0 leaves the decoder.
     - low
     - Byte 6 lies in codeword A and byte 7 in codeword B. The joiner corrects the raw number with the
       status error entries at positions 6 and 7 when the status arrives, as it corrects the header.
     - ``link_rx_repeat`` (number corrected in either read), ``formal_ll_join``
       (``c_repeat_corrected_number``)

Second LL position at x8
------------------------

To bring the x8 LL latency to 14 cycles we proposed a second LL position in the x8 flit. Header type 3
becomes a payload flit whose words 32 to 47 are an LL window (descriptor in word 32, message in words 33 to
46) instead of bulk, and idle flits always carry the window. The packer would decide the window four
cycles after beat 0, so a message waits at most three cycles for a position and the chain becomes hold 1,
wait 3, decision to pins 5, high half 1, lanes 3, tap 1. A reviewer who had no part in it worked the
proposal against the requirements. The proposal had the packer reserve the window only while LL traffic was
active. That proposal was not built. The rows below are the faults found, with the fixes that the second
proposal carries and the tests that now cover them in the built design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - X1
     - The first LL message after 64 quiet slots finds a payload flit packed without a window, because the
       type is fixed when beat 0 is decided. It waits for the next beat 0 and takes 17 to 18 cycles. Type 1
       flits replayed at x8 (packed in a quiet period, or at x16 before a drop to x8) do the same.
     - high
     - Reserve the window in every payload flit packed at x8 and drop the activity rule. Replays of flits
       packed without a window need an inserted idle flit (X3).
     - ``ll_cut_x8`` (random LL input at 12% of the slots, so quiet gaps come and go)
   * - X2
     - At x16 idle flits (and type 3 flits replayed after a switch to x16) would take a message every two
       cycles. With verdicts 40 cycles late, 22 copies are live against 16 receive indices, and final copies
       need 8 output beats per 4 cycles.
     - high
     - Never fill the window at x16 (an empty descriptor is sent). At x8 at most 12 copies are live and the
       output is exactly full, which the specification must state.
     - built as stated, and stated in ``interface.rst``. ``fec16_storm`` and ``ll_cut`` run at x16, where
       the tap never reads beat 2
   * - X3
     - A go-back-N replay of flits whose beat 0 carried bulk and that have no window holds the LL message
       for the whole replay, up to 512 cycles at x8.
     - medium
     - When the holding register is full and the next replayed flit has no free position, insert an idle
       flit carrying the message, as a stored flit with bulk in beat 0 does today.
     - ``ll_in_replayed_flit_x8``
   * - X4
     - A message taken by the window at decision time and cut by a retrain before beat 2 leaves the pins is
       neither sent nor held, so it never gets a verdict.
     - medium
     - Hold each placed message until its beat has left the pins, and offer it first after the retrain when
       no byte of it left. The message number rejects a duplicate. Every copy of a cut flit is poisoned.
       Built for the window as a hold until beat 2 has left the packer, which an abort can stop only in the
       cycle after the window decision. A window message whose beat left the packer and a beat 0 message of
       a cut flit are lost as before.
     - ``link_tx_retry`` (six aborts in the cycle after a window decision, each message sent again first);
       at the top level ``align_slip_x8_fec8`` on seeds 1, 2, 7 and 10, whose retrains each hit that cycle
       once (cover point ``c_held_taken_again`` of ``kd_pack_assembly``)
   * - X5
     - A segment that spans the window needs a second segment header at word 48, so the window costs 17
       words of bulk per flit, 28% to 45% of the x8 bulk area depending on the mode.
     - low
     - State the cost in the specification and measure x8 bulk goodput with the window.
     - cost stated in ``interface.rst``; ``x8_window_goodput`` measures x8 bulk goodput with and without
       window messages (no target)

Second proposal
~~~~~~~~~~~~~~~

The second proposal keeps the position in beat 2 and moves the choice of the window into beat 2 itself,
so it costs bulk only in the flits that carry a message there.

- Type 3 becomes a payload flit with a segment boundary at word 32. At x8 every new payload flit is packed
  as type 3, whatever the LL traffic, and idle and control flits sent at x8 keep the same boundary. At x16
  payload flits stay type 1.
- The window is a segment of kind 2 at word 32 with length 15. Word 33 holds the LL descriptor and words
  34 to 47 the message, so message byte k is flit byte 136 + k. An empty window is a null segment, and the
  receiver's segment walk skips kind 2 like a null segment.
- The packer decides the window at phase 4 of the x8 slot, from the holding register at that cycle. At x8
  the planner plans each flit as two halves of two beats (words 1 to 31 and words 32 to the bulk end), each
  in the two variants it already has for beat 0, so the second half is planned with and without the window
  before its decision. The second half keeps the line count, deficits and turn of the flit, and the offers
  of every class are cut again to the lines left at its start.
- The tap copies a raw beat 2 read at x8 whose flit type is idle, control or 3, whose word 32 is the window
  header and whose descriptor is valid. A window copy commits when the CRC passes, no correction touched
  byte 0 or bytes 128 to 191, and its number is new. The joiner checks the number of beat 0 and then the
  number of the window against the window that the first check left.
- An x8 slot without a window (a replayed flit, or an x16 plan sent at x8) holds LL input off from its
  decision to phase 3, and a message waiting at the decision of a stored flit with bulk in beat 0 rides an
  inserted idle flit, as today.
- The bulk cost is one segment header in a type 3 flit whose bulk would cross word 32, and 16 more words in
  a flit whose window carries a message. At 16 parity that is 1 of 53 bulk words in a flit without a
  message. We estimated about 8,500 cells and 1,200 um2 for the packer, the joiner and the LL port. These
  figures come from the cell counts in ``implementation.rst`` and were not synthesized.

The same reviewer worked the second proposal. It found X1 to X5 fixed, with the gaps and new faults below.
The second proposal is built with the fixes of X1 to X5 and Y1 to Y5 as the rows state them, and
``ll_cut_x8`` gives 14 cycles on seeds 1 to 10. The formal harness of ``kd_ll_join`` still reads every flit
at x16 (``formal.rst``). The decoder keeps all four beats of every flit read at x8, so that the joiner sees
a corrected beat 2 of an idle flit with a window message.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Y1
     - At x8 a flit with a message in both positions owes two verdicts in the cycle of its join, 10 cycles
       after its last beat at the fast path, and the verdict output gives one per cycle. The second leaves at
       11 cycles, in every such flit.
     - high
     - A second verdict lane (``o_llv2_valid``, ``o_llv2_index``, ``o_llv2_tag``, ``o_llv2_commit``,
       ``o_llv2_reason``) carries the window copies of the joiner. Aborted and hidden-message verdicts stay
       on the first lane.
     - ``ll_cut_x8`` (every verdict within 10 cycles, seeds 1 to 10), ``bridge_ll`` (verdicts on both
       lanes in one cycle)
   * - Y2
     - An abort between the decision of the first half of a payload flit and phase 4 leaves its second half
       undecided. The cut flit is stored with beats 2 and 3 of the flit that used the entry before, and the
       replay sends stale words at word 32 that pass the new CRC.
     - high
     - The second half is always decided at phase 4 of the slot, whatever ``tx_en`` does. A second half
       whose pass never started is sent and stored as a null segment from word 32 to the bulk end, without
       a window, and every stored entry has all four beats of its own flit.
     - ``link_tx_retry`` (retry model with x8 halves and aborts at x8), ``retrain_replay_ll_x8``,
       ``retrain_phase_x8`` (``CTRL.RETRAIN`` on each of the eight cycles of the x8 slot, three times each,
       under saturated traffic)
   * - Y3
     - A message accepted just after the window decision of the slot before a control slot would wait 7
       cycles for the control flit's window.
     - medium
     - None in the design. The packer inserts an LL-only idle flit when a message waits at the decision of
       a control slot, and holds LL input off through the control slots that follow, at both widths. The
       rule is now written in ``interface.rst``.
     - ``ll_control_slots``, ``ll_control_slots_x8`` (LL latency through eight switches at each width,
       with the messages in the flit just ahead of a control flit counted)
   * - Y4
     - A message held for a flit cut by an abort is placed again with its own number. When the retrain
       fails into a link-down, link-up clears the counter and the receiver's window, and the held number
       later makes a fresh message with the same number a repeat.
     - medium
     - Held messages are dropped at every link-down and counted in ``CNT_LL_FLUSH``. A held message is
       placed again only after a retrain.
     - ``link_tx_retry`` checks that no held message is dropped without a link-down, and
       ``link_tx_ll_number`` that a message held at a link-down is dropped and the next link numbers from 0.
       ``ll_held_down_x8`` aims an abort at a window message and makes the retrain fail into a link-down,
       then checks ``CNT_LL_FLUSH`` and a fresh message with the same number
   * - Y5
     - A type 1 flit replayed at x8 whose stream data at words 32 and 33 look like a window would be taken
       by the joiner as a hidden window message and delivered.
     - medium
     - The hidden-window check applies the checks of the tap to the corrected values: type idle, control
       or 3, the flit read at x8, the window header in word 32 and a valid descriptor.
     - ``link_rx_win_lookalike`` (type 1 flits read at x8 with a window header and a valid descriptor in
       words 32 and 33, some corrected there)
   * - Y6
     - The cost estimate counted the packer only. The joiner keeps raw words 32 and 33 per decoder slot
       (1,024 flip-flops, about 373 um2).
     - low
     - The estimate above includes the receive side. Both units go through ``make synth`` before the
       format is fixed.
     - ``make synth UNIT=kd_link_tx`` and ``make synth UNIT=kd_link_rx`` on commit 170c83e. The transmit
       unit has 216,193 cells and 39,495.2 um2 and misses setup by 24.3 ps from ``i_ll_valid``, 3,802 cells
       and 432.8 um2 more than on commit c47cf76, a difference that also holds the WRR debt limit. With
       the separate take enable of the class queues (commit 5816c03) it meets setup with +262.5 ps
       (226,320 cells, 40,433.3 um2). The receive unit has 377,202 cells and 63,248.8 um2 with +5.2 ps. Its
       ``kd_ll_join`` holds 2,681 flip-flops and 2,902.4 um2, and the joiner's eight-entry final copy
       queue 3,749 flip-flops and 2,856.3 um2. The window is not counted apart from the other changes of
       the joiner.

Short idle flits at the decoder output
--------------------------------------

An idle flit without an LL message leaves ``kd_rs_dec`` as its beat 0 alone, so that the beat output can
work off the lag of a slow flit at x16 (``architecture.rst``, decoder output). This change of the boundary
between the decoder and the receive unit was reviewed after its RTL was written and before it was merged,
by a reviewer who had no part in it and worked from the requirements and the specification. The review
found the delivery rules sound: the decoder, ``kd_rx_order`` and ``kd_ll_join`` read the same raw beat 0
with the same error list, so a flit that leaves short and passes its CRC is idle in all three, and a flit
that only looks idle through an error fails. The rows below are the gaps it found.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - The beat count of an uncorrectable flit is not stated. A payload flit whose byte 0 error makes its
       raw type read idle, with nine errors in the other codeword, can leave as one beat or four depending
       on whether the partial error list is applied. The receive unit drops the flit either way, but a
       reference model cannot predict ``o_beat_last``.
     - low
     - The rule the RTL follows is now stated in ``architecture.rst`` (decoder output). The status of an
       uncorrectable flit has an empty error list, so the flit leaves as received and its received header
       decides between beat 0 alone and four beats.
     - ``rs_dec_directed``: a payload flit read as idle and an idle flit read as payload, each
       uncorrectable in either codeword and once correctable
   * - S2
     - The slot release of a short flit, three cycles after its beat, can fall in the cycle in which the
       beat 0 of the next payload flit reaches the decision stage. With four-beat flits only, the two were
       at least three cycles apart. The specification does not say what the release frees, and the one
       receive unit run with short flits failed ``a_decision_ready`` with a decoder model that broke the
       decoder's timing, untraced.
     - medium
     - ``architecture.rst`` now states that the release clears only the decision of its own slot in
       ``kd_rx_order``, 5 cycles after the beat leaves the decoder, and that it comes one cycle before the
       next flit in that slot can be taken at the earliest. The next flit's beat 0 and decision in the
       cycle of the release concern another slot. The decoder model of ``tb_kd_link_rx`` now keeps the
       decoder's beat timing and sends short flits. The earlier model that sent short flits, run again
       on its own tree in the seven ``link_rx`` tests on seeds 1 to 20, never failed
       ``a_decision_ready``. It failed ``a_fc_no_overflow`` of ``kd_ll_join`` in ``link_rx_ll`` and
       ``link_rx_ll_reorder``, because it also sent idle flits with an LL message short. The reported
       failure was reproduced with ``link_rx_status_burst`` and a model that breaks the two-pass rule of
       the decoder statuses, and is traced in ``architecture.rst`` (decoder statuses).
     - ``link_rx_random`` (requires a release in the cycle in which the next beat 0 reaches the decision
       stage), ``link_rx_status_burst``, the other ``link_rx`` tests, and ``a_decision_ready`` in every
       top-level test
   * - S3
     - The lag bound of 18 cycles and the catch-up counts come from the slowest beat latency measured in
       ``tb_rs_dec``, not from a stated bound. A decoder within the 40-cycle verdict limit but slower on
       the slow path would fail the count checks.
     - low
     - The latency budgets in ``architecture.rst`` now give the slow beat latency as 29 cycles (status 22,
       first beat 4, three more beats). The lag bound of 19 cycles and the counts of 5 flits at x8 and 8
       short flits at x16 are derived from it, and ``tb_rs_dec`` computes them the same way.
     - ``rs_dec_directed``, ``rs_dec_rand``

Flits of the previous link
--------------------------

The refusal of flits of the previous link at link-up (``link.rst``) changes a receive rule. It was reviewed
after its RTL was written and before it was merged, by a reviewer who had no part in it and worked from the
requirements and the specification only. The review found sound: a fast link-up with old flits whose
statuses come after it, one verdict per message across the drain sweep, a retrain (no link-up, nothing
marked), a replay in progress at the link-down, the ack and credit of a refused flit, a final copy that
leaves after the link-up, a slot reused while marked, and a reset of either side. The rows below are the
faults and gaps it found. Z2 to Z6 are closed, and Z1 is open in part. At the ports the next link-up comes
at least about 416 cycles after the abort (``link.rst``), and the assertions ``a_init_drained`` and
``a_init_rx_idle`` of ``kd_adapter`` check in every top-level simulation that the receive path has
drained by then, so the open part of Z1 concerns the unit rule alone.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Z1
     - A flit decided in the cycle of the link-up keeps its decision. A control flit keeps its switch
       word, a passing payload flit advances the expected sequence number in the cycle that resets it, a
       failing flit opens an error episode and a NAK, and its bulk enters the cleared class buffers. The
       rule does not say which write wins, and the verdict table's "delivers nothing" does not hold for a
       flit decided at or before the link-up and joined after it.
     - medium
     - Open in part. ``kd_rx_order`` already lets ``init`` win over the sequence advance, error episode,
       NAK, ack and credit of a decision in the same cycle, and ``link.rst`` now says so. The control word
       of a flit decided at ``init`` and the bulk of a flit decided at or before it are still passed on.
       Marking every flit that has not passed ``kd_rx_unpack`` and dropping the beats of a marked slot is
       not built. At the ports ``a_init_rx_idle`` checks that no flit is left in the decoder or the link
       receiver at ``init``.
     - ``a_init_rx_idle`` in the top-level runs; no ``link_rx_stale_up`` case aims a decision at the
       link-up cycle
   * - Z2
     - A join in the cycle of the link-up writes the window that the link-up clears. If the join wins, a
       fresh message of the new link whose number equals the old highest number is aborted as a repeat.
     - medium
     - The RTL already gave the clear priority. ``link.rst`` now states it, and ``a_window_init`` checks
       that the whole window (valid bit, highest number and map) is empty in the cycle after the link-up.
     - ``a_window_init`` in every simulation; no test is known to join a passing flit in the link-up
       cycle
   * - Z3
     - The verdict table's row for a refused flit does not say whether a message that only the corrected
       header shows gets a copy, and gives reason 3 where the raw-LL-error row gives reason 1.
     - low
     - Reworded. The row now gives reason 3 when the CRC passes and 2 otherwise whatever the correction,
       no copy and no verdict for a message that only the corrected header shows, and precedence over the
       correction, raw-LL and not-qualified rows, as ``kd_ll_join`` does.
     - no test aims a hidden message, a raw LL error or a correction at a refused flit
   * - Z4
     - "Link-up" is not named as one cycle (the ``init`` of bring-up or ``o_link_up``, at least 128 cycles
       apart), and neither unit states which link owns a raw beat 0 taken in that cycle.
     - low
     - Stated. ``link.rst`` names the ``init`` cycle for the window clear, both marks and the transmitter
       clear, and gives a raw beat 0 taken in that cycle to the new link in both units, as the RTL does.
     - no test places a raw beat 0 in the link-up cycle
   * - Z5
     - The text says the case arises when the link comes up within a few cycles, which the bring-up rules
       never allow. Only that timing keeps the case of Z1 away from the ports, and no assertion checks it.
     - low
     - Fixed. ``link.rst`` states the bound (at least about 416 cycles from the abort to ``init``, with
       the lane assignment counted), and ``kd_adapter`` asserts that ``init`` comes only while
       ``kd_link_rx.o_drained`` is high (``a_init_drained``) and the decoder and the link receiver are
       idle (``a_init_rx_idle``). The ``link_rx`` unit tests do not reach these assertions.
     - ``e2e_basic``, ``down_storm``, ``down_storm.d32``, ``retrain_replay_ll``, ``ll_in_replayed_flit``
       and ``fec16_storm`` pass on seed 1 with both assertions (``make test``)
   * - Z6
     - The slot reuse argument uses the 40-cycle verdict limit as a bound on the corrected beat 0, which it
       is not. The conclusion holds with the decoder's in-order output and its measured latency.
     - low
     - Reworded with the decoder's in-order output and the latency budgets of ``architecture.rst``. No
       proof bounds the wait.
     - ``a_reuse_after_copy`` and ``a_reuse_after_retire`` in every run

Fill turn of the bulk arbitration
---------------------------------

The fill turn (``architecture.rst``, bulk arbitration) shares the space that a holder waiting for credit
leaves by weight, as the share rules of ``interface.rst`` ask. It changes no rule at the ports. It was
reviewed from its proposal by a reviewer who had no part in it and worked from the requirements, the
proposal and the specification, without the RTL. The review agreed that the share rules already ask for
the weighted split, and found the rows below. W6 concerns the design before the fill turn.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - Weight 15 on classes 0 and 2 to 7, weight 1 on class 1, 16 parity, LL in every beat 0. Class 0
       holds the turn and waits for credit, and the first fill turn skips class 1, which has nothing
       queued. Class 1 fills its queue, classes 2 to 7 take fill turns, and class 0's credit returns. The
       turn resumes at class 7 and then goes to class 0 with a new quantum, which is next after class 7,
       before class 1. Class 1 waits for two turns of class 0, about 210 to 225 slots against 205.
     - medium
     - Covered by the bound. A class that filled beside the holder before its credit returned waits for
       the same two turns, which a mask of the filled classes would not remove, so ``interface.rst`` now
       gives the bound beside a holder that waits for credit one more turn term for that holder. With B
       of 37 words the bound is 226 slots, which covers six fill turns, two turns of class 0 and the two
       slots of planning ahead. ``a_service_bound`` adds the term.
     - ``link_tx_wrr_bound_stall`` passes on seeds 1 and 2 against 226 slots, with longest waits of 178
       and 180 slots, and ``a_service_bound`` holds in it.
   * - W2
     - A holder held by its credit to 70% of the words runs out of credit inside each flit. A fill turn is
       given only at the first bulk beat of a flit, so none is given, and the fill holder of an earlier
       turn leads the rest of each flit with no quantum for it. The rest of the beats go to the equal
       fill rotation, so weights 4 and 2 beside it do not get 20% and 10%.
     - medium
     - Open. Letting no class lead before the first fill turn of a turn, and giving fill turns at any
       bulk beat, are not built (``known_issues.rst``).
     - ``link_tx_wrr_rate_fill`` passes on seeds 1 and 2. The peer frees the lines of class 0 at 575 per
       1,000 cycles, which holds it to 0.700 to 0.702 of the words, at credit delays of 20 to 23 cycles.
       Classes 1 and 2 get 0.199 to 0.200 and 0.099 to 0.100, each within 1% of its target. The assertion
       on the fill leader is not built.
   * - W3
     - A fill holder with words queued but no credit at a flit start passes the fill turn and loses a
       positive deficit, although it is not idle. If its credit returns a flit later, up to one fill
       quantum is lost in that round.
     - low
     - Not changed. A fill holder passes with nothing on offer and loses its deficit whether its queue is
       empty or its credit is out, which keeps every deficit at or below one quantum. The review could not
       show a share outside 0.9 to 1.1 from it.
     - ``link_tx_wrr_fill_credit`` passes on seeds 1 and 2. Beside class 4 (weight 15) waiting for credit,
       the peer frees the lines of class 5 (weight 4) at 340 per 1,000 cycles, so its credit runs out a
       line at a time. On seed 1 it placed 270,259 of the 272,560 words its credit allowed in 20 stalls of
       2,000 cycles, and class 6 (weight 2) took the rest within 0.9 to 1.1. The deficits are not visible
       at the ports, and the packer testbench has no replay, so neither is checked.
   * - W4
     - The holder waits and no other class is on offer. A fill pass without a candidate could give a
       quantum to a class with nothing on offer, or leave ``fill_ran`` naming a class of an earlier turn.
     - medium
     - Already so in the RTL. A fill pass needs another class on offer, and ``fill_ran`` is set only by a
       fill pass and cleared by every turn pass. The assertion the review asks for is not built.
     - ``link_tx_wrr_stall_all`` passes on seeds 1 and 2. The holder waits, every other class loses its
       credit until nothing is placed for 40 cycles, and the credits come back one class at a time, the
       holder's last. The longest wait after a credit return was 42 slots against 43 for classes of
       weight 2 beside one of weight 15, and 46 against 55 with eight classes (44 on seed 1 since the class
       queues take words only with the take enable). That a quantum goes only
       to a class on offer is not visible at the ports and is not checked.
   * - W5
     - The assertion that no deficit exceeds 960 words cannot show a second quantum for a class of weight
       7 or less, such as the weights 4 and 2 of ``link_tx_wrr_stall_fill``.
     - low
     - Open. An assertion that a quantum of either pass is added only to a spent deficit, which does not
       depend on the weights, is not built. ``a_one_quantum`` (960 words) is the only check.
     - Not built as a test. The check is an assertion in the bookkeeping, and the deficits are not visible
       at the ports, so no check there can tell a second quantum from a long turn. ``a_one_quantum`` (960
       words) is the only check.
   * - W6
     - At x8 with an LL message in beat 0 and in the window, a 16-parity flit gives the holder 20 bulk
       words after up to three segment headers, not the 36 of the bound. With weight 15 on seven classes
       and 1 on the waiting one, the wait is about 322 slots against 205.
     - medium
     - Fixed in the specification. ``interface.rst`` derives B, the fewest words a flit gives the
       holder, from the flit format for each width, mode and use of the LL positions (20 words in this
       case, 49 at most because of the line limit), and the turn term is ceil(64 w / B) + 2. The
       bound is 352 slots for the light class here and 308 for a class of weight 15. ``a_service_bound``
       in ``kd_pack_beat`` checks the bound of the current width and mode in every run.
     - ``link_tx_wrr_bound_x8`` passes on seeds 1 and 2. A class of weight 15 waited 266 slots against
       308, and 231 when class 1 was the light one. The light class waited 107 and 108 slots against
       352. The assertion held in every ``link_tx_wrr*`` test and in ``link_tx_packer`` and
       ``link_tx_packer_1ch`` on seeds 1 and 2, and in ``wrr_return``, ``wrr_return.s2``,
       ``e2e_basic``, ``ll_cut_x8``, ``x8_window_goodput``, ``mode_walk.req`` and ``stream_goodput``
       (which still misses its goodput target).

Shared line plan of the receive class buffers
---------------------------------------------

The line plan (``architecture.rst``, receive line plan) replaces the eight copies of the fragment select,
the two merges and the write lanes in the class buffers by one plan on word sources. It changes nothing at
the ports of ``kd_link_rx`` except after ``init`` (F6). It was reviewed from its proposal by a reviewer
who had no part in it and worked from the requirements and the proposal, without the RTL. The review
found the plan sound for two fragments of one class in a beat, for back-to-back beats, for a class
without fragments and for the queue bound, and reported the rows below. The review also asked for a check at
the receiver of the limit of four lines written per class and flit (``interface.rst``), which the packer
enforces and which bounds the write queues. We tried it in ``kd_rx_unpack`` and did not keep it, because
the packer model of the receive unit testbench limits the lines started per flit instead
(``known_issues.rst``).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - The case for the plan rested on the falling-edge write port of the RAM wrapper, on which the
       direct write of the class buffer missed setup. With the port of the class buffers on the rising
       edge again, that path has a full period, so timing decides neither for the plan nor against the
       central form of the implementation notes, and the area baseline was synthesized against the
       failing half-period constraint.
     - medium
     - The choice was made on area, against a baseline on the rising-edge port (``make synth
       UNIT=kd_rx_msgbuf`` on commit 7eb534c: 31,801 cells, 6,343.5 um2, +335.0 ps). The central form
       keeps the 512-bit merges and lanes on data and adds an eight-way read of the open lines for each
       of its three steps, so it was not built. Neither form may add a cycle to the credit loop, and the
       plan adds none. The plan saves 49,713 cells and 5,250.6 um2 over the eight buffers and the
       unpacker, and gains setup margin (``implementation.rst``).
     - ``make synth UNIT=kd_rx_msgbuf``, ``kd_rx_msgbuf.rreq`` and ``kd_rx_unpack``
       (``implementation.rst``). ``stream_goodput`` prints the same credit loop, worst and mean.
       ``make synth UNIT=kd_link_rx`` is not run.
   * - F2
     - The cycle table of the proposal still showed the falling-edge launch. If the wrapper registered the
       write on the rising edge, a line into an empty buffer would be read one cycle before it is written.
     - medium
     - The class buffers use the wrapper with ``WRITE_ON_FALL`` low, which feeds the macro write pins from
       the wrapper's inputs with no register, so the line is written at the end of the cycle in which the
       plan is applied, as before. ``architecture.rst`` gives the cycles. ``a_no_rw_collision`` of
       ``kd_ram_1r1w`` already checks that no read meets a write of the same address.
     - ``link_rx_msgbuf``: one short message into the empty buffer with the reader ready, data checked
       at ``o_line``. The traces of ``link_rx_random`` and ``link_rx_unpack`` record each RAM write enable
       and address.
   * - F3
     - The proposal took the arrival of the stage D offsets from the slack of the registered port, which
       says nothing about the combinational offsets, and dropped the output delay of that run.
     - low
     - The plan register was measured instead of estimated. Its worst path starts at ``i_slot_deliver``
       and has +272.8 ps. A first version chained the offsets on delivered fragments, which put the flit
       decision in front of the rotation (+29.5 ps), so the chain for the rotation now runs on the
       fragments of the beat and only the plan waits for the decision.
     - ``make synth UNIT=kd_rx_unpack``
   * - F4
     - A reset of one cycle in mid-traffic clears the line count and picks of the plan register but loads
       its open-line sources from the beat in the plan stage, so the buffer applies sources of fragments
       it did not pick. From random state the unused source code can appear as well.
     - low
     - The open-line sources are reset to the open line with the counts and picks, and cleared by
       ``init``, so a one-cycle reset leaves a consistent plan. The buffers decode the unused code as the
       open line. ``a_plan_sources`` checks that no source names a fragment that was not picked and that
       the unused code never appears.
     - ``link_rx_random.short_reset``: ``link_rx_random`` with its reset in mid-traffic one cycle long, from
       random initial state with assertions on
   * - F5
     - The proposed check that a plan has at most three lines is vacuous on a 2-bit field.
     - low
     - It is replaced by checks that can fail: no lines without a fragment (``a_plan_lines_need_fragment``),
       at most two with one fragment (``a_plan_lines_one_fragment``), at most one with one fragment on an
       empty line (``a_plan_lines_from_empty``), and three only after a partial line
       (``a_plan_three_lines_held``). A mutant row on the line count is not added by hand, because rows
       enter the table only by the script's draw.
     - ``link_rx_msgbuf`` fails on two planted copies of the plan (deliberate test bugs): one line added
       to every plan (``a_idle_class_holds``) and one added to every plan that completes a line
       (``a_plan_lines_from_empty``).
   * - F6
     - ``init`` in the cycle a beat that closes a line is in the plan stage. The plan register takes the
       beat's lines from the offsets before the clear, and the cleared buffer writes and later frees a line
       that the sender never spent credit on.
     - low
     - The plan register is cleared by ``init`` with the offsets, so the beat in the plan stage writes
       nothing. Beats in the two stages before it still reach the buffers (``known_issues.rst``).
     - ``link_rx_msgbuf``: ``init`` in the plan cycle and in the apply cycle of a line-closing fragment,
       no line and a freed count of zero afterwards. No ``link_rx_*`` case puts ``init`` on beats in
       flight, so the line traces of those tests do not change.
   * - F7
     - The proposal placed the plan register at the same edge as the fragment data in one place and one
       cycle ahead of it in another, which would pair a plan with the data of the beat before.
     - low
     - The plan register is in ``kd_rx_line_plan`` inside ``kd_rx_unpack``, and it is loaded at the same
       edge as the rotated data (``o_frag_data``). The buffer testbench and the proof harness drive the
       plan's inputs in one cycle and register the data into the buffer, as the unpacker does.
     - ``link_rx_msgbuf`` checks that a plan picks only slots that carried a fragment of its class in its
       beat. The ``rx_msgbuf`` proof uses the same pairing.

Shorter decoder slow path
-------------------------

The slow path of ``kd_rs_dec`` was cut from 18 to 14 cycles between the last beat and the status, because
the stream credit loop crosses it twice (``architecture.rst``, decoder slow path). The solver runs its 16
iterations in three stages instead of four, and the Chien search and the Forney step each lose one
register. The proposal was reviewed by a reviewer who had no part in it and worked from the requirements
and the proposal, without the RTL. The review confirmed the iteration counts, the 6-cycle solver latency
for both t, the output order across parity switches, the Chien and Forney timeline, the status arbiter
cases and the saving of 4 cycles per pass. The rows below are the faults it showed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - B1
     - The proposal ran three iterations per cycle in stage 0, whose first cycle also carries the codeword
       select and the t mask. With the input delay of the unit budget that stage keeps about +5 ps before
       placement, and below zero after routing on the proposal's own scaling of the layout loss.
     - medium
     - The stages run 2, 3 and 3 iterations per cycle. Stage 0 keeps the select, the mask and two
       iterations, as before. Stage 1 ends an 8-parity codeword after one iteration of its second cycle
       (``T4_TAP``), so t = 4 gets 2 + 2 + 3 + 1 iterations. Stage 2 keeps ``BYPASS`` and the drop.
     - The galois and reedsolo vectors of every ``tb_rs_dec`` test, which fail on a wrong iteration
       count (seeds 1 to 3). Timing is open: ``make synth UNIT=kd_rs_dec`` has not completed on this
       change, and the stage sets have not been synthesized or laid out.
   * - B2
     - The source of the drop at the Chien input was not stated. Read from a register of the fast verdict
       after the codeword has left stage 2, it can hold the verdict of the next flit, so a slow flit loses
       its status and the status arbiter hangs, or a fast-solved flit gets a second status. The proposed
       latency assertions also had no reset qualifier and did not allow for dropped codewords.
     - medium
     - Stage 2 marks a codeword dropped when it enters, and the mark travels with the codeword to the
       status. A dropped codeword keeps its valid, so the latency assertions hold for every codeword. They
       are written with ``disable iff (!i_rst_n)``. ``a_status_once``, ``a_status_before_reuse`` and
       ``a_status_before_beats`` check one status per completed flit.
     - ``rs_dec_directed``: fast-solved and slow flits alternating back to back in both orders, at x16
       and x8, for t = 8 and t = 4, and across 16-to-8 and 8-to-16 parity switches. ``rs_dec_reset``
       runs the assertions through a reset with flits in every stage.
   * - B3
     - The verdict budget row listed syndromes 1, BM 6, Chien 1 and Forney 2, which leaves out 4 cycles of
       the decoder. With the decoder at its status budget of 18 the verdict takes 24 cycles, and 26 when
       the CRC term takes two passes.
     - low
     - The row reads lanes 3, decoder 18, CRC and verdict 3 or 5, so 24 or 26 within the specification's
       40. The credit loop is 136 cycles with one pass per flit and 140 with two.
     - ``fec16_storm.req``: LL verdicts at most 10 and 20 cycles (10 and 40 in the specification).
       ``stream_goodput`` (seed 1): credit loop 139.1 cycles mean and 146 worst of 150. No test yet
       measures a slow two-pass flit behind status arbiter waits.
   * - B4
     - The proposal gave four XOR levels per product bit of a variable GF(2^8) multiply. With the field
       polynomial folded in, bits 2 to 7 sum 17 to 24 partial products and need five levels, and the sum
       of the two products adds one more.
     - low
     - The specification gives five levels per product bit and one for the sum. The stage arrangement of
       B1 is to be judged on the synthesis of the real stages.
     - Text only, no synthesis figure yet (B1)

Final copy queue by decoder slots
---------------------------------

We built a final copy queue of ``kd_ll_join`` with a beat 0 and a window entry for each decoder slot, its
copies in a RAM addressed by slot, and a flit that takes a slot that has not retired refused at its join,
so that the queue could never overflow and a reused slot could never give the old outcome. A reviewer who
had no part in it worked from the requirements and the description of the change, without the RTL. The
review found the sizing by slots sound and recounted the x8 occupancy as 6 or 7, and showed the faults
below. We read Q2 and Q3 against that RTL. The change was not kept, because ``ll_fc_stress`` on seed 3
then reached 7 entries at x16 and a speculative copy took a receive index whose earlier copy still waited
for its final copy, where the 8-entry queue passes the same seed. The rows stay as findings for the next
attempt at the queue bound (``known_issues.rst``, final copy queue and slot reuse).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Q1
     - A clash is possible across a switch from x8 to x16 or behind a hidden copy, since no margin is shown
       there. A clashed flit whose LL message was corrected, or whose message was clean, loses the message
       with an aborted verdict, where the requirements promise a final copy or a commit.
     - high
     - The change was not kept. The fix proposed is to key the copy RAM by the queue's write pointer, keep
       the outcome with the entry, and bound the queue count instead.
     - None
   * - Q2
     - A clashed flit that cleared the joined state of its slot would leave the queued copy of the earlier
       flit waiting at the head for the clashed flit's join, and stop the queue.
     - high
     - Not a fault of the change as built: the head waited on a copy outcome that only a flit without a
       clash wrote or cleared.
     - Read from the RTL of the change
   * - Q3
     - If a slot retired on the state of its latest flit alone, a second flit could take a slot whose copy
       from two flits before still waits, and overwrite that copy's RAM entry and outcome.
     - medium
     - Not a fault of the change as built: a held flag per RAM address, set at the push and cleared at the
       pop, made such a slot clash.
     - Read from the RTL of the change
   * - Q4
     - Sized by slots, the queue no longer fails at 9 entries, so a fault of the LL port that slows final
       copies passes every test until copies wait long enough to clash, and the refusal path cannot run in
       a passing test.
     - medium
     - The 8-entry queue is kept, and ``a_fc_no_overflow`` fires at 9. A bound on the wait of a final copy
       is not built.
     - ``ll_fc_stress`` and ``ll_fc_stress_x8`` (peak occupancy printed)
   * - Q5
     - The refusal did not state the verdict of the window copy and of a hidden message of a clashed flit.
     - medium
     - Moot with the change not kept.
     - None
   * - Q6
     - The start rule of the LL port lets a final copy start in the cycle before a tap, so its second beat
       meets the first beat of the next speculative copy.
     - high (the port pushed the copy back a cycle, 15 cycles of LL latency at x8)
     - A final copy starts only in the cycles of raw beats 0 and 2 at x16 and of every raw beat at x8,
       when that beat makes no copy, and only when the lane layer shows no tap in the next cycle. The
       flag covers the x16 beat 0 that follows x8 beat 3 at a width switch and flit 0 after alignment,
       where the beat pattern alone let the copy start. ``a_final_clear_of_tap`` and
       ``a_first_beat_next`` of ``kd_ll_port`` check it (rows T1 to T4 below).
     - ``ll_final_latency_x8``, ``bridge_ll`` (width switches with final copies waiting)
   * - Q7
     - The count gave at most one entry waiting at x16, but an entry offered a cycle after it is ready and
       started up to 3 cycles later overlaps the next push, so two can wait.
     - low
     - The count in ``architecture.rst`` now gives two at x16.
     - ``ll_fc_stress`` (peak printed)

Final copy start cycles and LL input in a retrain
-------------------------------------------------

Three rules changed together: the offer bound of the transmit planner knows the end of a 256-word message,
LL input is held off while the transmitter sends no flits, and final copies start only in the cycles of
raw beats 0 and 2 at x16 and of every raw beat at x8 that makes no copy. Two reviewers who had no part in
the change worked it from the requirements, the specification and the proposed rules, the second with a
cycle model of the LL output. They found sound: the start cycles within one width, the LL latency of 14
cycles at x8 and 13 at x16 with final copies on the output, FEC switches and slips, the drain of final
copies at a link-down and a retrain, the occupancy count of the final copy queue within one width (peak 6
at x8, two waiting at x16), the slot reuse margins of 22 and 66 cycles within one width, a message
accepted in the first cycle of link-up, and the offer bound for messages of 255, 256 and 257 words. The
rows below are the faults and gaps they found.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - At a switch from x8 to x16 a final copy starts with the last x8 beat, which makes no copy, and its
       second beat meets the first x16 tap.
     - medium
     - The lane layer flags every cycle whose next raw beat can carry a copy (``o_rx_tap_ahead`` of
       ``kd_lane_rx``, high while the lanes look for flit 0), and no final copy starts there. The last x8
       beat before an x16 flit is then no start, and no speculative copy is delayed.
     - ``fc_switch_x8_x16``, ``bridge_ll``
   * - T2
     - At a switch from x16 to x8 two start cycles lie five cycles apart, and from x8 to x16 with the fix
       of T1 seven, so ``a_final_within_four`` would fire at a switch.
     - medium
     - The assertion starts its count again at the first x8 beat and at the x8 beat 3 before an x16 flit
       (and during the alignment search and at an abort), and ``architecture.rst`` states the longer
       gaps.
     - ``fc_switch_x16_x8``, ``fc_switch_x8_x16``
   * - T3
     - At x16 one start per 4 cycles meets up to one push per 4 cycles. A hidden final copy whose poison
       leaves the verdict queue after the start cycle loses 4 cycles, and the backlog stays while every
       flit owes a copy.
     - medium
     - x16 also starts in the cycle of a raw beat 0 that makes no copy, which the flit of a hidden message
       frees. That every lost start is made up is not shown.
     - ``fc_hidden_x16``, ``fc_hidden_x8`` (peak printed), ``a_fc_no_overflow``
   * - T4
     - From x8 to x16, flits that the decoder held back push two entries per 4 cycles against one start
       per 4 cycles, so an x8 backlog stays at x16. The bounds of ``architecture.rst`` leave about 3
       cycles of slot reuse margin there, and the cycle model 26.
     - medium
     - None. ``architecture.rst`` states that the margin is not shown, and ``a_reuse_after_copy`` and
       ``a_fc_no_overflow`` check every simulation.
     - ``fc_switch_x8_x16``
   * - T5
     - A message accepted a cycle before a retrain's abort is placed only after the retrain, 270 to 290
       cycles later and up to the retrain limit, which misses the 14-cycle LL latency.
     - high
     - None in the design: an abort by lost alignment or by the peer cannot be foreseen. ``interface.rst``
       states the wait, and ``known_issues.rst`` lists the miss.
     - ``retrain_ll_offer``, ``retrain_ll_offer_x8``
   * - T6
     - The rule named the abort by the fall of ``o_link_up``, which a retrain from the align state does not
       show.
     - low
     - ``interface.rst`` holds LL input off whenever the transmitter sends no flits and names the abort
       cycle for a link that is up only.
     - ``retrain_peer_align``
   * - T7
     - ``known_issues.rst`` told a held window message from one in the holding register by ``o_ll_ready``
       being high when ``o_link_up`` falls, which no longer holds.
     - low
     - The line now says that the ports cannot tell them apart.
     - ``ll_held_down_x8``
   * - T8
     - A bound grown from 255 words by the last word of a 256-word message would need 9 bits, and a
       256-word message with no credit has 256 words past its bound.
     - low
     - Not a fault as built: growth past 255 words is refused, and the end is taken from the unclipped
       remainder, so it stays unknown when 256 words lie past the bound (``a_ends_exact``).
     - ``x8_ll_full_packets``, ``x8_ll_random_packets``
   * - T9
     - The proposed rule gave the start cycles by raw beat and the copy cycles by tap, two frames a reader
       could mix.
     - low
     - ``interface.rst`` gives both by the cycle in which the beat is at the receive pins.
     - None

The lane layer's tap flag (``o_rx_tap_ahead`` of ``kd_lane_rx``, row T1) is a new signal between two
units, so it had a review of its own by a reviewer with no part in it, from the requirements, the
specification and the rule, with a cycle model of the rule (not of the RTL). It found sound: within one
width the flag removes no start cycle, the start gaps at a switch are 5 cycles (x16 to x8) and 7 (x8 to
x16), the flag and the taps read one count through FEC switches, reversal, a spare brought in at a flit
boundary and slips, a switch is announced at least 80 cycles ahead, a full queue drains in about 16 cycles
at a link-down, and no copy is delayed (13 cycles at x16 and 14 at x8). Whether a copy still waiting when
the search for flit 0 begins leaves in time was not decided.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T10
     - From x8 to x16 with every beat 0 and window owing a final copy and one flit 15 cycles slow, the
       start vetoed at the last x8 beat is never made up at x16, where the output is busy in every cycle,
       so the queue holds 8 entries at every push for as long as each x16 flit owes a copy (7 without the
       veto). One more lost start, for example by a hidden copy, would overflow it.
     - medium
     - None in the design. ``known_issues.rst`` lists the missing spare entry, and ``a_fc_no_overflow``
       checks every simulation. A deeper queue is the fix, in ``kd_ll_join``.
     - ``fc_switch_x8_x16`` (not aimed at this pattern), ``a_fc_no_overflow``
   * - T11
     - Only a model of the flag was tested: ``bridge_ll`` drives the flag itself. Read as the flit whose
       beat 0 leaves in this cycle, the flag would be low a cycle early, and with the delayed state gone
       a beat would be lost.
     - medium
     - ``a_tap_ahead`` and ``a_tap_ahead_exact`` of ``kd_lane_rx`` check in every top-level simulation
       that while aligned the flag is high exactly in the cycles before beat 0 and the x8 beat 2.
     - every top-level test, ``fc_switch_x8_x16``, ``mode_walk``
   * - T12
     - The final copy wait check restarts where the flag is high in two cycles in a row, so a flag that
       is high too often at x8 would leave no start and still keep the check quiet.
     - medium
     - ``a_tap_ahead_exact`` catches such a flag in the lane layer.
     - every top-level test
   * - T13
     - ``interface.rst`` said the next beat must not make a copy, which at x8 would rule out every start,
       and named only the cycle before flit 0, where the flag blocks the whole search for it.
     - low
     - ``interface.rst`` names the beats that can make a copy and the search.
     - None

Flits ahead of the own link-up
------------------------------

When the peer's READY is lost in bring-up, the peer starts sending flits a resend period before the own
transmitter, and the receive link layer used to deliver and ack them while the bridges still counted the
link as down and dropped their lines. We proposed that the receiver refuse payload in flits that arrive
while its own ``link_down`` is high: decided in turn, not delivered, no NAK, ack, credit and control words
used, LL unchanged, and the peer resends after the first NAK or its replay timeout. A reviewer who had no
part in the change worked it from the requirements and the proposal alone, and the protocol was
model-checked in ``model/bringup_late.m`` before the RTL changed (``protocol_model.rst``). The reviewer
found sound: a beat 0 in the cycle ``link_down`` falls, an early flit decided after the link-up, a CRC
failure of an early flit or of the first flit after the link-up, a lost NAK, a NAK meeting a timeout, a
full window at the peer, the sequence wrap (not reachable before the first ack), a READY lost in both
directions, a retrain and a link-down with its drain. The rows below are the faults and gaps.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - An early flit whose LL bytes were corrected: the copy is poisoned, and a rule that delivers nothing
       of an early flit would drop the corrected copy too, while the replay carries fresh LL content or
       none. The message would be lost.
     - high as proposed
     - None in the design: the final copy queue of ``kd_ll_join`` does not read the delivery decision of
       ``kd_rx_order``, so the corrected copy leaves as for any flit. ``link.rst`` states that the joiner
       takes no notice of the mark.
     - ``bringup_ready_lost_storm``
   * - E2
     - Replay starts without ack progress at the early peer: one per ``REPLAY_TIMEOUT`` until the late
       adapter's first ack, and the NAK adds one. With the reset values the limit of 8 is reached only
       after five or six consecutive losses of the same READY, against six or seven before the change.
     - low
     - None. The bring-up takes a NAK round trip and a replay longer before the first delivery.
     - ``bringup_ready_lost_twice`` (two losses, no retrain)
   * - E3
     - A mode switch that the early peer starts right after its own link-up, while the late adapter has
       not started its transmitter. The proposal did not say whether the late receiver follows the
       countdown or how the late transmitter takes the switch.
     - medium (open in the proposal)
     - The control word of an early flit reaches the lane layer when its CRC passes, as for any flit.
     - ``link_rx_early_up`` (control flit among early flits); ``bringup_ready_lost_switch`` (the
       countdown comes after both transmitters have started, ``known_issues.rst``)
   * - E4
     - The LL output of the late adapter delivers messages while its link still counts as down, which
       the port description did not say.
     - low
     - ``interface.rst`` says that the LL message of such a flit is delivered at once.
     - ``bringup_ready_lost`` (LL committed from flits before the link-up)
   * - E5
     - The model found that the first payload flit after a late link-up lies ahead of sequence 0 with no
       error episode open, which the rule of ``interface.rst`` for flits beyond a gap did not allow.
     - low
     - ``interface.rst`` now allows it and says that the flit opens the episode.
     - ``link_rx_early_up``, ``bringup_late_gap``
   * - E6
     - A late link-up while the peer has 64 flits unacked and sends only idle flits: no gap, no NAK, and
       only the peer's replay timer resends.
     - low
     - None. The replay timer bounds the wait.
     - ``bringup_late_full_window``
