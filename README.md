# Kitale-D2D

Kitale-D2D is a die-to-die adapter in SystemVerilog. It joins two dies over 16 data lanes and 2 spare lanes
per direction at 15.36 Gb/s each, on one 480 MHz clock with a 32-bit-per-lane PHY interface. Traffic moves
in 256-byte flits with run-time Reed-Solomon FEC (off, 8 or 16 parity symbols per codeword), CRC-32 and
go-back-N replay. The adapter carries an AXI4 subordinate and manager pair, four AXI4-Stream channels and a
cut-through low-latency (LL) message class whose speculative copy leaves the receiver before FEC and CRC
finish, followed by a commit or poison verdict.

```
  AXI4 sub/mgr --+                                                    +--> AXI4 sub/mgr
  AXI4-Stream ---+--> kd_link_tx --> kd_tx_fec --> kd_lane ==18 lanes==> |
  LL in ---------+    (class queues,  (CRC-32,     (stripe, map,        |
                       packer, retry)  RS encoder)  spares)             |
                                                                        |
  18 lanes ==> kd_lane --> kd_rs_dec --> kd_link_rx --> class buffers --+--> AXI4-Stream
               (deskew,  |  (syndromes,   (CRC, sequence, NAK,
                align)   |   fast path,    segments, LL verdicts)
                         |   BM, Chien, Forney)
                         +--> kd_ll_port (LL tap) --> LL out, verdicts
  kd_train (sideband, training, mode switch, repair)    kd_regs (APB4, counters, interrupt)
```

## Features

- 16+2 lanes, x16 and x8 widths, lane map and reversal found in training, deskew of up to 4 cycles, spare
  lanes brought in under traffic.
- Shortened RS(128, 128-2t) over GF(2^8), two codewords per flit, t = 0, 4 or 8 chosen at run time; a
  decoder that takes a codeword every two cycles with a direct one- and two-error fast path and pipelined
  Berlekamp-Massey, Chien and Forney stages.
- zlib CRC-32, 10-bit sequence numbers, a 64-flit replay buffer, go-back-N on NAK or timeout, cumulative
  7-bit acks and credits piggybacked on every header.
- Eight credited bulk classes (four AXI classes, four stream channels), a weighted round robin packer, and
  LL messages in beat 0 of the next flit, or at x8 also in a window in beat 2, numbered so that a flit read
  twice delivers its message once and a fresh message in a replayed flit commits.
- Mode and width switches agreed over the sideband and taken at a flit boundary with four control flits.
- APB4 registers, interrupt and error counters; the C register map is in `sw/kd_regs.h`.

The specification is in `doc/` (start with `doc/interface.rst`); `doc/known_issues.rst` lists what does
not work yet.

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with galois, reedsolo and numpy, and
the OpenROAD flow scripts with ASAP7 for synthesis and layout.

| command | what it does |
| --- | --- |
| `make test` | every test in `dv/tests.list` (unit and top level), self-checking, from random initial state, built with coverage on |
| `make test TEST=ll_cut SEED=11` | one test; `PHY_DLY=n` sets the channel delay of top-level tests |
| `make coverage` | line and branch coverage of `rtl/` and the cover points, merged from the last full `make test` |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net, and no undriven output bit of a module |
| `make formal` | every SymbiYosys proof in `formal/`, side by side (`doc/formal.rst`) |
| `make mutants` | the 30 drawn RTL faults, each on its own copy against its test, copies built side by side; each row proved equivalent is proved again with eqy or SymbiYosys |
| `make model` | the Murphi models of the replay, retry pipeline and mode-switch protocol (rumur; outside CI) |
| `make synth UNIT=kd_rs_dec` | ASAP7 synthesis of one unit or the whole design and slow-corner timing |
| `make budget FROM=kd_adapter INST=u_link_rx.u_join` | port delays of a sub-module read from the netlist of its parent's `make synth`, for the sub-modules that `syn/constraint.sdc` gives their own delays |
| `make pnr UNIT=kd_regs` | the stock OpenROAD flow through routing for one unit |
| `make gatesim UNIT=kd_regs` | a synthesized netlist in Icarus from X through reset; every control output must be known |
| `make netsim UNIT=kd_tx_fec TEST=fec_tx` | tests in Verilator with one unit's synthesized netlist in place of its RTL, on cell models generated from the PDK's Liberty files (outside CI) |
| `python3 scripts/seed_sweep.py --seeds 1-10` | every top-level test on a range of seeds, with a test-by-seed table (outside CI) |

CI runs `.ci/run`, which installs `lcov` and the Python packages and runs `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`.

## Measured results

Each figure comes from the command beside it on seed 1, or on the seed the requirements give where the test
name ends in `.req` (top-level tests at `PHY_DLY=8` unless the test sets its own). Misses are in
`doc/known_issues.rst`.

| figure | value | target | measured by |
| --- | --- | --- | --- |
| LL latency, input handshake to the peer's first output beat, x16, bulk saturated | 13 cycles | 14 | `make test TEST=ll_cut.req` (seed 11) |
| LL latency at x8 | 14 cycles | 14 | `make test TEST=ll_cut_x8` (seeds 1 to 10) |
| LL latency with final copies on the output (errors in half the flits, skew up to 3 cycles), x8 at 16 and 8 parity, and x16 | 14, 14 and 13 cycles (seeds 1 to 3; 818 to 1,356 copies a run within two cycles of a final copy) | 14 | `make test TEST=ll_final_latency_x8`, `TEST=ll_final_latency_x8_p8` and `TEST=ll_final_latency` |
| LL handshakes from a retrain's abort to the first flit after it, x16 and x8, 17 retrains | 0; worst latency of the other messages 13 and 14 cycles; a message held at the abort delivered once, 287 to 291 cycles later | 0; 14 | `make test TEST=retrain_ll_offer` and `TEST=retrain_ll_offer_x8` (seeds 1 to 3) |
| x8 stream packets of 1,024 bytes on four channels beside LL in every cycle, both ways, FEC off and 16 parity, 20,000 cycles | every packet delivered whole once, every LL message committed once | all | `make test TEST=x8_ll_full_packets` and `TEST=x8_ll_full_packets_p16` (seeds 1 to 10) |
| LL verdict after the last beat at x8, no errors, beat 0 and window copies | 10 cycles | 10 | `make test TEST=ll_cut_x8` (seeds 1 to 10) |
| LL verdict after the last beat, at most two errors per codeword | 10 cycles | 10 | `make test TEST=fec16_storm.req` (seed 3, `PHY_DLY=32`) |
| LL latency through the control slots of eight FEC switches, x16 and x8, bulk saturated | 13 and 14 cycles | 14 | `make test TEST=ll_control_slots` and `TEST=ll_control_slots_x8` (seeds 1 to 3) |
| LL verdict after the last beat, any correctable pattern | 20 cycles | 40 | `make test TEST=fec16_storm.req` |
| longest gap without payload in a mode or width switch | 48 cycles | 256 | `make test TEST=mode_walk.req` (seed 5) |
| longest gap without payload after an injected error, same run | 184 cycles | `REPLAY_TIMEOUT` + 32 | `make test TEST=mode_walk.req` |
| stream goodput, 16 parity, errors in every codeword, `PHY_DLY=32`, one channel | 97.78% (97.78% on seeds 2 and 3) | 97% | `make test TEST=stream_goodput` |
| stream goodput, same, four channels | 97.34% (97.77% and 97.67% on seeds 2 and 3) | 97% | `make test TEST=stream_goodput` |
| x8 stream goodput with the LL window, 16 parity, four channels, no errors: no LL, LL in 5% of the cycles, LL in every cycle | 95.39%, 84.66% and 37.77% of 103.68 Gb/s (x16 in the same run 97.62% of 207.36 Gb/s); 94.99% to 95.47%, 83.71% to 84.66% and 37.77% to 38.18% on seeds 1 to 3 | none stated | `make test TEST=x8_window_goodput` |
| data words per x8 flit, same run: below x16 with no LL, and with LL in 5% of the cycles against the figure that the format of `interface.rst` gives (15 words per beat 0 message, 16 per window message) | 1.21 (1.11 to 1.48 on seeds 1 to 3); 45.72 against 45.43 | 1 (one segment header at word 32, `interface.rst`), no target | `make test TEST=x8_window_goodput` |
| replay goodput, one uncorrectable flit per 1,000, 8 parity, `PHY_DLY=32` | 95.77% of the error-free run | 95% | `make test TEST=replay_goodput` (seed 7 gives 95.48%, seed 8 96.04%) |
| LL latency, back-to-back LL messages | 13 cycles | 14 | `make test TEST=dr5_ll_b2b` |
| AXI single-beat writes and reads accepted per offered cycle | 1.00 and 1.00 | 1.00 | `make test TEST=axi_single_beat` (seeds 1 to 8) |
| AXI requests open at a link-down, last answer after the link-down | at most 2 cycles over owed beats plus stalls | 2 (`interface.rst`) | `make test TEST=axi_drain_slow` and the drain check of every top-level test |
| R beats and B answers with the peer's own answer leaving after a link-down (output stage) | at most 2 R beats and 1 B answer | 2 each (`interface.rst`) | `make test TEST=axi_drain_slow` (seeds 1 to 5 and 9) and the stage count of every top-level test |
| AXI requests taken while the link is down: SLVERR, and no new request before the last has ended | every one in every top-level test | all | the hold check of every top-level test |
| random resets, link disables, slips, retrains and mode requests under saturated traffic | 20 of 20 seed runs passed as recorded on commit 1a34372 and were not repeated as a set; on seed 1 now, worst bring-up 809 cycles | all; bring-up 1,115 + 3D + 2L (1,181 here), retrain limit 16,384 | `make test TEST=down_storm` and `down_storm.d32`, seeds 1 to 10 |
| LL copies held at a link-down, drained with traffic resumed at once | 44 cycles | 120 (unit test) | `make test TEST=link_rx_quick_up` |
| lost flit alignment, slip to retrain, FEC off, x16 | 1,035 cycles | 1,040 (`link.rst`) | `make test TEST=lane_train_align_lost_off` |
| lost flit alignment, slip to retrain, 16 parity, x16 | 43 cycles | 48 (`link.rst`) | `make test TEST=lane_train_align_lost_p16` |
| retrains under saturated traffic, exactly-once delivery | 12 of 12, 8 during a replay | all | `make test TEST=retrain_replay` |
| LL copies of flits read across a slip that commit | 0 | 0 | `make test TEST=align_slip_fec0` |
| decoder status after the last beat, up to 2 errors per codeword | 5 cycles | 5 (budget) | `make test TEST=rs_dec_directed` |
| decoder status after the last beat, any correctable pattern | 15 cycles | 18 (budget) | `make test TEST=rs_dec_directed` (seeds 1 to 3) |
| decoder last beat in to last corrected beat out | 22 cycles | 25 (budget) | `make test TEST=rs_dec_directed` (seeds 1 to 3) |
| CRC term after a two-pass decoder status, real `kd_crc_fix` fed by the decoder | 4 cycles | 4 (budget) | `make test TEST=rs_dec_switch` |
| receive pins to raw beat 0 at x16 | 3 cycles | 3 (budget) | `make test TEST=lane_train_bringup` |
| peer held in reset to local link-down | 1,810 to 2,048 cycles | 2,048 + sideband delay + 4 (`link.rst`) | `make test TEST=lane_train_peer_reset` |
| packer slot use, one stream channel, 1,024-byte packets, 16 parity | 97.76% | 97% | `make test TEST=link_tx_packer_1ch` |
| packer slot use, four stream channels | 97.75% | 97% | `make test TEST=link_tx_packer` |
| WRR shares, every class saturated | within 0.001 of the weight share | within 10% | `make test TEST=link_tx_wrr` |
| WRR shares beside a class held by its own credit | class 1 0.665 against 0.682 | within 10% | `make test TEST=link_tx_wrr_ratio` |
| WRR, a class that ran alone beside a class that joins it | class 1 0.757 against 0.748, no starvation; weight 1 joining weight 4, 0.203 against 0.200 | within 10% | `make test TEST=link_tx_wrr_ratio` |
| WRR shares after credit stalls of the turn holder, weight 15 beside three classes of weight 2 | holder 0.715 against 0.714, debt carried out of a stall at most 97 words | within 10% | `make test TEST=link_tx_wrr_stall` |
| WRR shares of two classes of weights 4 and 2 that fill beside a holder waiting for credit | 0.669 and 0.331 against 0.667 and 0.333 | within 10% | `make test TEST=link_tx_wrr_stall_fill` |
| WRR, stream channel 0 runs alone, then AXI writes join it | 0.201 against 0.200 | within 10% | `make test TEST=wrr_return` (seeds 1 and 2) |
| WRR service, first handshake to the class at the pins after it joins | 5 and 6 flit slots (5 and 5 on seed 2) | 10 and 14 (2 + S, `interface.rst`) | `make test TEST=wrr_return` |
| WRR service at x8, 16 parity, LL in beat 0 and the window, seven classes of weight 15 and one of weight 1 | 266 and 231 flit slots for a class of weight 15, 107 and 108 for the light class (seeds 1 and 2) | 308 and 352 (2 + S with B = 20, `interface.rst`) | `make test TEST=link_tx_wrr_bound_x8` |
| bring-up time with a PARAM missed and a stuck lane each way | 1,075 cycles | 1,175 (1,115 + 3D + 2L) | `make test TEST=lane_train_bringup_bound` |
| LL messages in flits read twice whole (16 whole-slot slips, payload and idle) not delivered exactly once | 0 of 8,974 | 0 | `make test TEST=ll_slot_slip` |
| fresh LL messages in replayed flits aborted as repeats | 0 (287 committed) | 0 | `make test TEST=ll_in_replayed_flit` |
| LL verdict after the decoder status | 2 cycles | 2 (budget) | `make test TEST=link_rx_random` |
| peak occupancy of the final copy queue of the LL joiner under LL stress with aimed faults and FEC switches, x8 and x16 | 5 and 2 of 8 entries (4 and 2 on one of seeds 1 to 3) | none stated (6 derived in `architecture.rst`) | `make test TEST=ll_fc_stress_x8` and `TEST=ll_fc_stress` |
| RTL line and branch coverage over the passing tests | 98.9% (4,362 of 4,409) and 97.7% (15,735 of 16,102), commit a156d43 | 90% | `make coverage` |
| test plan cover points hit | 61 of 61 | all | `make coverage` |
| mutants killed, proved equivalent, waived, open (30 rows) | 23, 6, 1, 0 (commit a156d43) | all killed or proved, at most 2 waived | `make mutants` |

The seed sweep (`python3 scripts/seed_sweep.py --seeds 1-10`) ran every top-level test of commit 376249f
on seeds 1 to 10, 654 runs in all (a test with a fixed seed in `dv/tests.list` runs once). 620 passed, 31
were listed known failures (`ll_cut_x8`, `stream_goodput` with one channel, `wrr_return` and
`wrr_return.s2`) and 3 failed: `axi_drain_slow` on seeds 2, 4 and 9, where the testbench did not allow a
response that sat in the output stage at a link-down to be taken late while the manager stalled. The
testbench now allows it. A second sweep ran on commit 5b8a98d (with the WRR turn and debt limit, the packer
word rotation, the receive buffer output stage, the LL window at x8 and the refusal of flits of the previous
link) for seeds 2 to 10 and was stopped after 395 runs: seeds 2 to 5 of every top-level test, and seeds 6
and 7 of some. 388 passed, 6 were the listed `stream_goodput` miss and one failed: `ll_slot_slip_x8` on seed
2 overflowed the final copy queue of the joiner. The queue now has eight entries, and the six LL tests at x8
and with slips pass on seeds 1 to 10 with it. On that RTL (commit e4d0e5a) seeds 6 to 10 of every top-level
test then ran, 378 runs in all: 373 passed and 5 were the listed `stream_goodput` miss. A sweep of commit
ef3311b ran seeds 2 and 3 of the 72 top-level tests that have no fixed seed and are not listed known
failures (`stream_goodput` left out), with `--jobs 2`: all 144 runs passed.

Synthesis on ASAP7 at the slow corner, before placement and with an ideal clock (`make synth UNIT=<unit>`).
The figures of `kd_tx_fec`, `kd_train`, `kd_stream`, `kd_tx_msgq` and `kd_crc_fix` are from earlier RTL
and were not repeated; `kd_ll_port` was repeated for its slack only. `kd_link_tx`
synthesized alone once missed by 55.3 ps on paths from its `i_abort` input; the abort now enters the slot
decision a cycle late. On commit 170c83e, with the LL window at x8, it missed by 24.3 ps on paths from
its `i_ll_valid` input into three class queues. The queues now get the take count ahead of a separate
take enable, and on commit 5816c03 the unit meets timing with +262.5 ps, and with +262.5 ps again on
commit ef98b89, which adds the fill turn of the WRR (228,811 cells). On commit 1244f16, whose offers count
the credit that arrives after the queue state is registered, it meets timing with +140.5 ps (245,698
cells), on a path from the `i_cls_line` input into the falling-edge write data of a class queue (8 levels),
and the worst endpoint of the packer has +345.1 ps. `kd_link_rx` on commit 170c83e
meets timing with +5.2 ps, and with +135.8 ps on commit 7e733b2, where the LL joiner reads its slot
tables a cycle ahead. `kd_lane` was not repeated after the
change of flit 0 detection; `kd_lane_rx` alone gives +373.7 ps. The whole design was synthesized on
commit edb9ddf (`make synth UNIT=kd_adapter`): 987,840 cells and 158,712.7 um2, meeting the clock with
+43.7 ps before placement, on a path from a log register of the decoder's fast path to the short flit
mask of its flit buffer (36 levels), with -17.4 ps of hold before placement. On commit 50b39d8 it gave
988,078 cells and 158,714.3 um2 with the same slack and path. On commit b188e6e it gave 981,226 cells with 236 register files and
158,158.2 um2, +71.6 ps, with the worst path from the flit decision of `kd_rx_order` through the line plan
of the receive class buffers into its register (42 levels). The line plan took 64,681 cells and 5,953.8 um2 out of the receive link layer against the run on commit 5267e2e
(1,047,874 cells, +200.4 ps). The run on commit 170c83e had missed by 48.6 ps on the LL verdict outputs,
which the early slot table read of the LL joiner fixed. Its area per module and the cuts we propose are in
`doc/implementation.rst`.
`kd_rs_dec` alone gave +115.3 ps on commit
170c83e and +7.6 ps on commit 45a2fe0, which holds back a status for a cycle after a two-pass status. Both
worst paths run from a log register of fast path 1 to the short flit mask of the flit buffer (37 and 36
levels). In the two timing reports the part after the fast path output takes 960.1 and 958.7 ps, so the
loss lies in the mapping of the fast path itself, whose RTL did not change. With the three-stage solver
(commit baa2b31) it gives +33.7 ps and 205,823 cells, on the same kind of path (36 levels), and the worst
endpoints of `u_bm`, `u_chien` and `u_forney` have +478.9, +816.8 and +394.5 ps.

| unit | cells before | cells now | worst setup slack now |
| --- | --- | --- | --- |
| `kd_tx_msgq` (one class queue) | 67,116 | 15,613 and 16 `fakeregfile_32x46` | +353 ps |
| `kd_crc_fix` | 44,566 | 26,029 | +477 ps |
| `kd_axi_bridge` | 145,263 | 79,652 | +346 ps |
| `kd_link_tx` | 228,811 and 144 register files (+262.5 ps, commit ef98b89, with the fill turn) | 245,698 (commit 1244f16, offers with the credit that arrived) | +140.5 ps |
| `kd_flit_packer` | 94,379 (-498 ps) | 91,156 (commit 446e3a5, own logic split into `kd_pack_slot` and `kd_pack_assembly`; 88,437 with +223.2 ps on commit ef3311b, before the split) | +310.2 ps |
| `kd_rx_msgbuf` (one class buffer, 128 lines) | 34,397 | 25,387 and 9 register files (output stage in the RAM read register, lines planned in `kd_rx_unpack`, which grew from 28,963 to 34,710 cells) | +710.7 ps |
| `kd_stream` | 15,728 | 16,185 | +370 ps |
| `kd_ll_port` | 6,823 | 7,106 | +322 ps |
| `kd_rs_dec` | 208,942 and 14 register files (+7.6 ps, commit 45a2fe0) | 205,823 (commit baa2b31, three-stage solver) | +33.7 ps |
| `kd_link_rx` | 403,196 (+502.5 ps) | 379,999 and 78 register files (commit 7e733b2, LL joiner tables read a cycle ahead; 377,202 with +5.2 ps on commit 170c83e) | +135.8 ps |
| `kd_tx_fec` | | 39,828 | +141 ps |
| `kd_lane` | | 61,260 | +591 ps |
| `kd_train` | | 11,173 | +385 ps |
| `kd_regs` | | 6,333 | +571 ps |
| whole design, `kd_adapter` | 981,226 and 236 register files (+71.6 ps, commit b188e6e, with the line plan) | 987,840 (commit edb9ddf, flits ahead of the own link-up refused; 988,078 on 50b39d8) | +43.7 ps |

Layout (`make pnr UNIT=<unit>`, stock OpenROAD flow through routing) takes every unit of up to about 60,000
cells whole (`kd_regs`, `kd_ll_port`, `kd_train`, `kd_stream`) and `kd_lane`, `kd_axi_bridge`, `kd_link_tx`,
`kd_link_rx`, `kd_rs_dec` and `kd_tx_fec` by their sub-modules, each distinct module once, all from the one
`syn/config.mk` and `syn/constraint.sdc`. The glue between sub-modules and the paths between units are
timed only in the whole-design synthesis. Two sub-modules that sit inside a path with no register,
`kd_rs_enc` and `kd_ll_join`, take the port delays of their place in a larger netlist (`make budget`) in
place of 30% of the period on each port. The modules and their state are listed in
`doc/implementation.rst`. These passed, with every net routed, no router DRC violation and no negative
slack:

| module | setup slack slow / fast | hold slack slow / fast | commit |
| --- | --- | --- | --- |
| `kd_regs` | +673.2 / +730.1 ps | +33.1 / +17.1 ps | 170c83e |
| `kd_rx_order` | +118.7 / +464.8 ps | +44.3 / +20.0 ps | edb9ddf (flits ahead of the own link-up; passed before on 170c83e) |
| `kd_crc_rx` (with `kd_crc32_beat`) | +403.7 / +923.6 ps | +26.3 / +13.8 ps | 170c83e |
| `kd_rs_syndrome` | +728.7 / +1,082.5 ps | +41.5 / +17.6 ps | 170c83e |
| `kd_deskew` | +651.3 / +1,211.7 ps | +13.9 / +6.9 ps | f684096 (second attempt, RTL of 170c83e) |
| `kd_retry` | +352.7 / +348.3 ps | +66.7 / +28.9 ps | f42071e (every write enable on the rising edge; passed before on c7d15cd) |
| `kd_ll_port` | +303.1 / +560.5 ps | +11.1 / +4.6 ps | 50b39d8 (final copy start cycles and the tap flag of the lane layer; passed before on f42071e) |
| `kd_credit_report` | +540.8 / +668.6 ps | +35.3 / +22.1 ps | 1d72e96 |
| `kd_lane_err` | +990.0 / +1,230.4 ps | +43.2 / +17.8 ps | 1d72e96 |
| `kd_train` | +377.7 / +627.2 ps | +29.7 / +15.9 ps | 1d72e96 |
| `kd_stream` | +339.5 / +567.4 ps | +30.3 / +15.9 ps | cf8b963 (RTL of 1d72e96) |
| `kd_rs_flitbuf` | +267.0 / +306.6 ps | +25.9 / +8.2 ps | ef3311b (third attempt, falling-edge write port) |
| `kd_rs_chien` | +539.9 / +991.0 ps | +45.6 / +15.2 ps | ef3311b |
| `kd_pack_slot` | +234.6 / +515.0 ps | +44.2 / +15.1 ps | 024ee13 (LL input held off while `tx_en` is low; passed before on 4b4f047) |
| `kd_rs_enc` | +149.3 / +399.8 ps | +47.7 / +23.5 ps | 1aaa0b4 (second attempt, port budgets of `kd_tx_fec`) |
| `kd_tx_msgq` | +101.8 / +226.2 ps | +37.2 / +17.7 ps | 1b18226 (write address and data on the falling edge, enable on the rising edge) |
| `kd_rs_bm_stage` | +328.7 / +887.4 ps | +70.0 / +17.9 ps | 26ea14e (stages 0 and 1 of `kd_rs_bm`) |
| `kd_lane_rx` | +382.2 / +738.1 ps | +42.4 / +17.5 ps | 47a7756 (with the tap flag; first finished run) |

Misses and runs not finished:

- `kd_tx_fec` whole: a miss after two attempts (+14.0 ps after global routing, detailed routing stopped
  with 2,887 violations). It is laid out by its sub-modules instead: `kd_rs_enc` above and `kd_crc32_beat`
  inside `kd_crc_rx`.
- `kd_ll_join`: a miss after two attempts with 30% port delays (-307.1 ps after clock tree synthesis on
  commit ef3311b, from `i_crc_calc` to `o_vd2_reason`). With the port budgets of the whole design (commit
  8d2d204) it has +190.3 ps before placement; that layout has not run.
- `kd_crc_fix`: stopped in detailed routing (2,335 violations in the second iteration, commit ef3311b).
- `kd_lane_tx`: stopped in detailed routing in an earlier round.
- `kd_pack_assembly` (14,537 violations after the first iteration) and `kd_rs_bm_stage.bypass` (5,965):
  stopped in detailed routing at the end of the round.
- `kd_axi_mgr` (commit f42071e): ended twice in detailed routing when the kernel ran out of memory (3,151
  violations at 60% of the first iteration, 8.7 GB), while test builds shared the machine; +49.2 ps after
  global routing. Not counted as an attempt.
- Not run: `kd_rs_fast`, `kd_axi_sub`, `kd_pack_plan`, `kd_rx_unpack`, `kd_rx_msgbuf` (both sets) on the
  line plan, and the three stage sets of `kd_rs_bm_stage`, `kd_rs_chien` and `kd_rs_forney` on the
  three-stage solver, whose RTL changed since their runs (`kd_rs_bm_stage` and `kd_rs_chien` passed on
  earlier RTL).

Since the passes of `kd_retry` and `kd_rs_flitbuf`, every register file write enable and the whole write
port of the decoder's error list RAM launch on the rising edge (commit 5267e2e), because the whole-design
synthesis missed at those falling-edge registers. `kd_retry` passed again on that RTL (commit f42071e), and
`kd_rs_flitbuf` has not been laid out on it.

`make gatesim` passes its reset check on the netlists of
`kd_regs`, `kd_rs_dec` and `kd_tx_fec`, on that of `kd_link_rx` on commit 170c83e, and on those of the
whole design on commits 170c83e and b188e6e,
once the fields of the window verdict lane were listed as data outputs in `syn/gatesim_data.txt`; `make netsim` passes `regs_apb`, `fec_tx` and the three decoder tests on the netlists of `kd_regs`,
`kd_tx_fec` and `kd_rs_dec`, and `e2e_basic`, `fec16_storm.req` and `mode_walk.req` with the `kd_tx_fec` or
`kd_regs` netlist in both adapters. `e2e_basic` also passes with the `kd_link_tx` netlist in both adapters, and on the netlist of the whole design (commit 7eb534c, 1,048,640 cells) with `make netsim UNIT=kd_adapter TEST=e2e_basic SEED=1 BUILD_JOBS=2 NETSIM_BLOCKS=5000`, which builds every netlist module of at least 5,000 cells as a Verilator library of its own. On the same build `fec16_storm.req`, `mode_walk.req` and `ll_cut` (seed 11) pass with the latencies and switch gap of the RTL (see `doc/implementation.rst`).
