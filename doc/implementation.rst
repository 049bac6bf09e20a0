Implementation
==============

We synthesize and lay out the adapter with the OpenROAD flow scripts (ORFS) on the ASAP7 PDK, at 480 MHz
(2,083 ps) on its single clock. One configuration, ``syn/config.mk``, and one constraint file,
``syn/constraint.sdc``, serve every run. ``DESIGN_NAME`` selects the module, so the whole design and each
unit are built the same way. The whole design is far past 40,000 cells, so layout runs unit by unit.

Running the flow
----------------

.. list-table::
   :header-rows: 1

   * - command
     - what it does
     - output
   * - ``make synth UNIT=<module>``
     - ORFS synthesis (Yosys with the slang front end), then OpenSTA on the netlist at the slow corner
     - ``build/synth/<module>/``: ``synth.log``, ``timing.rpt`` and the netlist under ``results/``
   * - ``make pnr UNIT=<module>``
     - ORFS from synthesis through detailed route, then the sign-off check below
     - ``build/pnr/<module>/``: ``flow.log``, ``check.rpt``, ORFS logs and reports
   * - ``make synth UNIT=<module>.<set>``, ``make pnr UNIT=<module>.<set>``
     - the same for the module with the parameters that ``config.mk`` gives the set (``kd_rx_msgbuf.rreq``,
       ``kd_rs_bm_stage.bypass``)
     - ``build/synth/<module>.<set>/``, ``build/pnr/<module>.<set>/``
   * - ``make synth UNIT=<unit> FROM=<module>``
     - OpenSTA alone on the instance of ``<unit>`` inside the netlist of ``make synth UNIT=<module>``, or on
       that whole netlist when the two names are equal
     - ``build/synth/<unit>/timing_in_<module>.rpt``
   * - ``make budget FROM=<module> INST=<instance paths>``
     - OpenSTA on the netlist of ``make synth UNIT=<module>``: the port delays of each named instance
       (Constraints)
     - ``build/synth/<module>/budget.rpt``
   * - ``make gatesim UNIT=<module>``
     - the netlist of ``make synth`` in Icarus from X through reset
     - ``build/gatesim/<module>/``: ``tb.v``, ``sim.log``

``UNIT`` defaults to ``kd_adapter``. ``NUM_CORES`` sets the threads of the tools and defaults to ``nproc``.
Synthesis and layout start from an empty build folder, so each figure comes from a complete run.
``KD_NETLIST`` points ``make gatesim`` at another netlist, such as the one a layout run wrote.

The synthesis timing is taken before placement, with an ideal clock and no wire load. It prints the cell
count, the area, the worst setup slack, the five worst endpoints with their logic depth (cells between the
launching register or port and the endpoint, buffers included) and the worst slack of the endpoints in each
instance below the top. Synthesis flattens small modules into their parent, and the cells of a flattened
unit keep its instance name as a prefix, so they are counted with it. Its hold figure means nothing before clock tree synthesis and is not used.

The hierarchical netlist keeps one module per instance, so ``FROM`` times a unit as it was built inside a
larger run, under the same constraint file and its own port delays. No path then crosses the unit's ports
from a neighbour.

``make pnr`` passes only if every one of these holds, and a missing file or an unparsed report fails it:

- ``design_is_routed`` finds no open net in the routed database.
- The detailed router leaves no DRC violation. Its report ``5_route_drc.rpt`` lists none and its last
  iteration reports zero violations.
- After extraction with OpenRCX, the worst setup and the worst hold slack are not negative at the slow (WC)
  and at the fast (BC) corner, four figures in all.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
     - SystemVerilog front end; ORFS maps the cells with its own ABC script afterwards
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - units keep their boundaries, so ``synth_stat.txt`` gives cells and area per instance
   * - ``VERILOG_DEFINES``
     - ``KD_ASAP7_MACROS``
     - the RAM wrappers map arrays to ASAP7 macros
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - cells are mapped for the slow corner, and repair and sign-off use both corners
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_128x64``, ``64x64``, ``32x46``, ``fakeram7_256x256``, ``64x256``
     - macros the wrappers can use
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8,192
     - the constant tables of ``kd_crc_fix`` and the decoder map to logic, and every RAM sits behind a wrapper
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40%, 0.55
     - room for hold buffers and for the wide buses of the datapath units
   * - ``CORE_UTILIZATION`` of ``kd_ll_port``
     - 20%
     - 2,241 pins on 1,151 um2 of cells need a longer die edge than 40% gives
   * - ``CORE_UTILIZATION``, ``IO_PLACER_H``, ``IO_PLACER_V`` of ``kd_stream``
     - 20%, ``M4 M6``, ``M5 M7``
     - 5,343 pins on 2,065 um2 of cells. Pins on two layer pairs need 293 um of edge, and the core edge at
       20% is 1.4 times that (7,432 pin slots).
   * - ``CORE_UTILIZATION`` of ``kd_axi_mgr``
     - 30%
     - 2,873 pins on about 3,500 um2 of cells. At 40% the edge would hold only about 1.35 times the pins,
       within the error of the area estimate, and at 30% about 1.55 times.
   * - ``IO_PLACER_H``, ``IO_PLACER_V`` of ``kd_flit_packer``
     - ``M4 M6``, ``M5 M7``
     - 6,737 pins on about 10,200 um2 of cells, for a layout of the whole packer. On M4 and M5 the edge at
       40% holds 0.97 times the pins, and on two layer pairs about 1.7 times.
   * - ``CORE_UTILIZATION``, ``IO_PLACER_H``, ``IO_PLACER_V`` of ``kd_pack_assembly`` and ``kd_pack_slot``
     - 20%, ``M4 M6``, ``M5 M7``
     - 5,835 pins on 3,430 um2 of cells and 1,587 pins on 353 um2. On two layer pairs at 20% the edges
       hold about 1.6 and 1.9 times the pins.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``, ``CELL_PAD_IN_SITES_*`` of ``kd_tx_fec``
     - 30%, 0.48, one site
     - room for pin access, because detailed routing at 40% and 0.55 did not converge
   * - ``MACRO_PLACE_HALO``, ``CORE_UTILIZATION`` of ``kd_rs_flitbuf``, ``kd_tx_msgq`` and ``kd_rx_msgbuf``
     - 4 um, 30%
     - the tap cell step removes the rows within 2 um of a macro, so a halo of 2 um left no row between two
       register files, and clock tree synthesis of ``kd_rs_flitbuf`` placed two clock buffers there that
       detailed placement could not legalize. The wider halos need a larger core.
   * - ``KD_MAX_BUFFER_PERCENT``, ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL`` of ``kd_rs_flitbuf``,
       ``kd_tx_msgq`` and ``kd_rx_msgbuf``
     - 60%, ``syn/hold_buffers.tcl`` for both
     - the register files have a hold time of 50 ps in both corners, and at the default limit of 20% of the
       instances hold repair of ``kd_rs_flitbuf`` stopped at -18.0 ps. The hook adds the limit to the
       repair step of the flow.
   * - ``HOLD_SLACK_MARGIN`` of ``kd_deskew``
     - 10 ps
     - 2,687 register to register and port to register endpoints without logic. Repair reached +5.2 ps on
       all of them and then stopped at its buffer limit on the way to 20 ps.
   * - ``VERILOG_TOP_PARAMS`` of ``kd_rx_msgbuf.rreq``
     - ``DEPTH 32``
     - the 32-line class buffer, passed to slang as ``-G``
   * - ``VERILOG_TOP_PARAMS`` of ``kd_rs_bm_stage.tap``
     - ``ITERATIONS 3 T4_TAP 1``
     - stage 1 of ``kd_rs_bm``, passed to slang as ``-G``
   * - ``VERILOG_TOP_PARAMS`` of ``kd_rs_bm_stage.bypass``
     - ``ITERATIONS 3 BYPASS 1``
     - stage 2 of ``kd_rs_bm``, passed to slang as ``-G``
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 20 ps, 20 ps
     - repairs run on estimated parasitics, the sign-off check on extracted ones
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are left to ABC

The nested ``.f`` lists are expanded in ``config.mk``. Under ``KD_ASAP7_MACROS`` the wrappers tile
fakeregfile (1R1W) or fakeram (one port) macros. The macro libraries have one corner, so ORFS reads the same
``.lib`` for WC and BC and macro timing does not change between corners.

Constraints
-----------

- One clock ``core_clock`` on ``i_clk`` with a 2,083 ps period.
- Clock uncertainty of 50 ps on setup and 20 ps on hold. A hold check compares one edge with itself, so
  jitter does not enter it, and clock skew is computed once the tree is built.
- Every port other than the clock has a maximum delay of 30% of the period (624.9 ps) and separate minimum
  delays: 20 ps on inputs (a register's clock-to-output time) and -20 ps on outputs (a register's hold time).
- The port delays are referenced to the clock pin of one of the module's own registers. Before clock tree
  synthesis this is the ideal clock edge. After it, the neighbour of a port is clocked with the module's own
  insertion delay, as a register on the same tree would be. Referenced to the clock port instead, every
  input would reach its first register a whole insertion delay early and hold repair would run out of
  buffers.

No path carries a false-path or multicycle exception.

Two sub-modules sit on paths that have no register inside them by design, and with 30% of the period on
each side of such a path they cannot meet their own constraints: ``kd_rs_enc``, whose CRC symbols come
through the CRC logic of ``kd_tx_fec`` and whose parity passes one select before the output register of
``kd_tx_fec``, and ``kd_ll_join``, whose verdicts run from the CRC inputs to the verdict select of
``kd_ll_port`` within the verdict cycle. These two take the delays of their place in a larger netlist
instead, typed into ``constraint.sdc`` rounded up to 5 ps. ``make budget FROM=<unit> INST=<instance
paths>`` reads them from the netlist of ``make synth UNIT=<unit>`` with ``syn/budget.tcl``: for each port
bus of the instance, the latest arrival at an input and the earliest required time at an output, over the
worst paths through it. The figures of ``kd_rs_enc`` come from ``make synth UNIT=kd_tx_fec``, those of
``kd_ll_join`` from the whole design on commit 5267e2e. The minimum delays stay as above.

.. list-table::
   :header-rows: 1

   * - module
     - port
     - maximum delay (ps)
     - from
   * - ``kd_rs_enc``
     - ``i_crc_symbols``
     - 1,290 (input)
     - ``kd_tx_fec``
   * - ``kd_rs_enc``
     - ``o_parity``
     - 115 (output)
     - ``kd_tx_fec``
   * - ``kd_ll_join``
     - every input but ``i_rst_n``
     - 95 to 275, ``i_fc_ready`` 970
     - ``kd_adapter``
   * - ``kd_ll_join``
     - every output
     - 125 to 1,055, the verdict fields 650 to 910
     - ``kd_adapter``

Other units keep the 30% rule, although the same reports show that some of their neighbours take more. In
the whole design the outputs of the fast path of the decoder meet their loads after 678 to 879 ps of logic
in the status arbiter, and those of the Chien stage after up to 853 ps. Such paths are timed in full only in
``make synth UNIT=kd_adapter``, which meets setup (below).

Under ``KD_ASAP7_MACROS`` the register file wrapper ``kd_ram_1r1w`` can launch the write address and write
data of its macros from registers on the falling edge (parameter ``WRITE_ON_FALL``). The macro takes them on
the next rising edge, the same edge as without the registers. The macros have a hold time of 50 ps on every
input pin, and a write port fed from a port or a register through little logic needed a chain of hold
buffers on each data bit (``kd_retry`` below). The falling edge gives those pins half a period of hold
margin, and the logic in front of them gets half a period (1,041.5 ps) instead of a full one. STA times
these half-cycle paths from the clock alone, so they need no exception. The write enable is never moved.
It comes from the rising edge in every instance, because it is one net per tile, which hold repair delays
cheaply, and in most users it is the last signal of the port to settle. The read port stays on the rising
edge too. Its pins have the same hold time, but they take only the read address and enable, a few nets
that hold repair can delay once for all tiles.

The replay buffer (``kd_retry``), the beat RAM of the decoder's flit buffer (``kd_rs_flitbuf``) and the
transmit class queues (``kd_tx_msgq``) set ``WRITE_ON_FALL``. The error list RAM of the flit buffer does
not, because its whole write port comes from the fast path through the decoder's status logic (whole-design
synthesis below). The receive class buffers (``kd_rx_msgbuf``) keep the rising edge as well. With half a
period ``make synth UNIT=kd_rx_msgbuf`` missed by 651.7 ps on commit ef3311b, from ``i_frag`` through the
fragment pick and merges to the write data of the macro. Their write data is now built from the word sources
of the line plan of ``kd_rx_unpack``, and the falling edge has not been tried on that RTL. ``kd_ram_1p``
moves its whole port to the falling edge, because its one address serves reads and writes. No unit uses it
at present.

.. list-table::
   :header-rows: 1

   * - module
     - launch edge
     - worst setup slack (ps)
     - worst hold slack (ps)
     - commit
   * - ``kd_retry``
     - falling
     - +349.0
     -
     - 9b41ef4
   * - ``kd_rs_flitbuf``
     - falling
     - +276.3
     -
     - 9b41ef4
   * - ``kd_tx_msgq``
     - falling
     - +380.0
     - +16.0
     - ef3311b
   * - ``kd_rx_msgbuf``
     - falling
     - -651.7
     - +19.0
     - ef3311b
   * - ``kd_rx_msgbuf``
     - rising
     - +335.0
     - +19.0
     - 7eb534c

The figures are from ``make synth UNIT=<module>`` at the slow corner before placement, on commits before
5267e2e, so the falling-edge rows still launch the write enable on the falling edge, and the
``kd_rs_flitbuf`` row has its error list RAM on the falling edge too. They were not taken again on the
current wrapper, except ``kd_rs_flitbuf`` (Layout results). In ``kd_retry`` the
worst path runs from the port ``i_st_idx[0]`` to the write address register (no logic), and in
``kd_rs_flitbuf`` from ``i_rst_n``, which gates the write enable and is not buffered before placement, so
that figure can shrink in a layout. In ``kd_rx_msgbuf`` the input delay of the unit run (624.9 ps) leaves
the fragment logic less time than it has inside ``kd_link_rx``, where ``i_frag`` comes from registers of
``kd_rx_unpack``, but the logic alone (about 1,000 ps) does not fit half a period either way.

Gate-level check
----------------

``make gatesim`` reads the netlist that ``make synth`` left for the unit, with the ASAP7 RVT cell models,
``empty.v`` and the behavioural macro models in ``syn/gatesim_macros.v``. ``syn/gatesim.py`` writes a
testbench from the netlist's port list at run time. Every register and macro starts at X. The testbench holds
``i_rst_n`` low for 16 cycles with every other input at 0, releases it and keeps the inputs idle for 64
cycles. Every output is sampled once per cycle in the last two reset cycles and in all 64 cycles after, and
the check fails if any bit of a control output is unknown. Outputs listed in ``syn/gatesim_data.txt`` are
data without a reset, with a reason each. They are sampled and counted but do not fail the check.

Icarus ignores the specify blocks of the cell models, so the run is zero-delay. It checks reset and X
propagation through the mapped logic, not timing. The macro models hold X until written.

Synthesis results
-----------------

Slow corner, ideal clock, before placement. Slack is the worst setup slack, and the worst path is given with
its logic depth. Macros are counted as cells. Every figure is from ``make synth UNIT=<module>``. The
per-instance slack of ``kd_rs_dec`` was taken again with ``FROM=kd_rs_dec`` on the netlist of that run,
because the instance breakdown was added to the report after it. The ``kd_adapter`` row is from a run on
the RTL of commit 170c83e, with the LL window at x8. The ``kd_link_tx`` row is from commit ef98b89, which has the fill turn of the WRR and
adds the separate take enable of the class queues, and the ``kd_link_rx`` row from commit 7e733b2, which
reads the joiner's slot tables a cycle ahead (below). On a shared machine ``kd_link_tx`` took 16 minutes
and ``kd_link_rx`` 34 minutes of wall time with ``NUM_CORES=2``, with at most 1.0 and 1.6 GB resident, and
the whole design 1 hour 20 minutes, 75 minutes of it in the Yosys step, with at most 3.7 GB resident in
one process (``/usr/bin/time -v``). The rows of ``kd_rs_bm`` and its stage module are from commit 7848aa7.
On commit ef3311b, where ``kd_rs_bm`` was one module, ``make synth UNIT=kd_rs_bm`` gave 76,787 cells,
9,023.3 um2 and +419.4 ps with the same flip-flops, so the four stages kept apart by the hierarchy came out
1,928 cells (2.5%) smaller.

.. list-table::
   :header-rows: 1

   * - module
     - cells (macros)
     - area (um2)
     - worst slack (ps)
     - worst path (levels)
   * - ``kd_rs_dec``
     - 208,160 (8 ``fakeregfile_64x64``, 6 ``fakeregfile_32x46``)
     - 28,034.7
     - +447.6
     - ``g_fast[0].u_fast/c_log_y2_r[0]`` to ``o_status[315]`` (32)
   * - ``kd_link_tx``
     - 228,811 (16 ``fakeregfile_128x64``, 128 ``fakeregfile_32x46``)
     - 40,724.9
     - +262.5
     - ``g_class[7].u_msgq/msg_tail_r[1]`` to ``u_packer/u_plan/u_offer/o_offer[376]`` (34)
   * - ``kd_link_rx``
     - 379,999 (54 ``fakeregfile_128x64``, 24 ``fakeregfile_32x46``)
     - 63,524.6
     - +135.8
     - ``u_join/join_number[9]`` to ``o_vd2_reason[0]`` (20)
   * - ``kd_regs``
     - 6,333
     - 924.7
     - +571.3
     - ``i_rst_n`` to ``o_pready`` (5)
   * - ``kd_rs_bm``
     - 74,859
     - 8,912.5
     - +476.4
     - ``i_tag[1]`` to ``g_stage[0].u_stage/o_state[304]`` (20)
   * - ``kd_rs_bm_stage``
     - 18,391
     - 2,200.0
     - +479.8
     - ``i_state[216]`` to ``o_state[302]`` (21)
   * - ``kd_rs_bm_stage.bypass``
     - 18,917
     - 2,245.7
     - +406.0
     - ``i_state[9]`` to ``o_state[400]`` (25)
   * - ``kd_adapter`` (whole design)
     - 981,226 (236 macros)
     - 158,158.2
     - +71.6
     - ``u_link_rx.u_order`` to ``u_link_rx.u_unpack/u_plan/o_plan[113]`` (42)

On commit 170c83e ``kd_link_tx`` missed the clock by 24.3 ps (216,193 cells, 39,495.2 um2) at bit 5 of
``rem0_r`` in class queues 3, 1 and 2 (32 levels). Those paths started at ``i_ll_valid`` with its port delay
of 624.9 ps and ran through the slot decision of the packer, which gated every class queue take, then
through seven buffers and the line compare and subtraction that give ``rem0_r``. The packer now drives
the take count of each class from the plan and the slot state alone and the decision as one take enable.
Each queue computes its next state for the take beside the held state, and the enable picks one of them at
its registers and at the read addresses of its column RAMs. The path from ``i_ll_valid`` now ends at a
read address of class queue 7 with +304.4 ps (23 levels). The worst path of the unit, from the message
tail of class queue 7 into the offer register of the planner, does not pass the changed logic. The packer
had +305.6 ps on that commit. The unit grew by 10,127 cells and 938.1 um2 against commit 170c83e. The
worst slack per instance is:

.. list-table::
   :header-rows: 1

   * - instance of ``kd_link_tx``
     - worst slack (ps)
   * - ``u_packer``
     - +262.5
   * - ``g_class[7]``
     - +304.4
   * - ``g_class[1]``, ``g_class[2]``, ``g_class[3]``
     - +314.6
   * - ``g_class[4]``
     - +331.6
   * - ``g_class[5]``, ``g_class[6]``
     - +350.7
   * - ``g_class[0]``
     - +354.0
   * - registers and outputs of the top level
     - +482.9
   * - ``u_retry``
     - +506.8

The timing report also gives the worst slack of the endpoints inside each instance below the top. For the
decoder:

.. list-table::
   :header-rows: 1

   * - instance of ``kd_rs_dec``
     - worst slack (ps)
   * - status arbiter and capture (top level)
     - +447.6
   * - ``u_flitbuf``
     - +451.7
   * - ``u_syndrome``
     - +710.2
   * - ``u_bm``
     - +801.0
   * - ``g_fast[0]``, ``g_fast[1]`` (fast path)
     - +811.3, +845.7
   * - ``u_chien``
     - +965.9
   * - ``u_forney``
     - +1,081.8

For the whole design the same report gives, per unit instance, on commit edb9ddf and, for comparison, on
commits 50b39d8, b188e6e and 170c83e:

.. list-table::
   :header-rows: 1

   * - instance of ``kd_adapter``
     - worst slack on edb9ddf (ps)
     - worst slack on 50b39d8 (ps)
     - worst slack on b188e6e (ps)
     - worst slack on 170c83e (ps)
   * - ``u_link_rx``
     - +112.4
     - +172.5
     - +71.6
     - +503.0
   * - ``u_rs_dec``
     - +43.7
     - +43.7
     - +93.4
     - +92.4
   * - outputs and registers of the top level
     - +164.0
     - +250.5
     - +220.2
     - -48.6
   * - ``u_regs``
     - +230.4
     - +317.0
     - +286.6
     - +60.9
   * - ``u_link_tx``
     - +399.6
     - +399.6
     - +318.7
     - +238.0
   * - ``u_tx_fec``
     - +509.5
     - +509.5
     - +545.7
     - +548.4
   * - ``u_axi_bridge``
     - +549.1
     - +558.2
     - +603.8
     - +651.0
   * - ``u_lane``
     - +742.7
     - +742.7
     - +729.8
     - +810.1
   * - ``u_ll_port``
     - +846.9
     - +847.0
     - +834.1
     - +366.0
   * - ``u_train``
     - +971.1
     - +971.1
     - +955.8
     - +960.1
   * - ``u_stream``
     - +1,101.7
     - +1,101.7
     - +1,101.7
     - +1,101.7

The run on commit edb9ddf, which refuses flits ahead of the own link-up, meets setup with +43.7 ps on the
same decoder path (987,840 cells, 158,712.7 um2) and took 45 minutes with ``NUM_CORES=3``, with at most 2.7 GB
resident. The early flag of ``kd_rx_order`` lies on the flit decision, and ``u_link_rx`` drops from
+172.5 ps to +112.4 ps. Its worst hold slack before placement is again -17.4 ps.
The run on commit 50b39d8, with the three-stage solver, the offers that count arrived credit and the
final copy start cycles, meets setup with +43.7 ps (988,078 cells, 158,714.3 um2) and took 1 hour 20
minutes with ``NUM_CORES=2`` on a shared machine, with at most 2.7 GB resident. Its worst paths run from a
log register of fast path 1 to the short flit mask of the flit buffer (36 levels), the kind of path of the
decoder's own run. Its worst hold slack before placement is -17.4 ps (the report does not name the
path), which the hold repair of a layout must cover. The run on commit b188e6e meets setup with +71.6 ps and
took 39 minutes, with at most 3.6 GB resident.
Its worst paths run from a register of ``kd_rx_order`` through its flit decision (``i_slot_deliver`` of
the unpacker, which arrives 873.3 ps after the clock on commit 5267e2e by ``make budget``) and the line
plan of ``kd_rx_unpack`` into the plan register (42 levels). That path came with the line plan. ``make
synth UNIT=kd_rx_unpack`` gives it +272.8 ps with the decision at the input delay of 624.9 ps. The run on commit 5267e2e, before the line plan, met setup with +200.4 ps (53 minutes, 3.8 GB), with
its worst paths from a log register of fast path 1 through the status arbiter of the decoder to the short
flit mask of the flit buffer (33 levels). An earlier run on commit 7eb534c, with the write address,
data and enable of the decoder's error list RAM and of the transmit class queues launched on the falling
edge, missed by 603.1 ps at the error list RAM, whose whole write port comes from the fast path through
the status logic, and by 111.2 ps at the write enables of the class queues (1,048,640 cells). The unit
runs of those modules had not shown this, because their inputs carry the port delay of 30% of the period
while the logic in front of them takes more (``make budget``, Constraints). The error list RAM now launches on
the rising edge, and every wrapper launches its write enable on the rising edge.

Synthesis flattened the glue of ``kd_link_tx`` into the top level and kept its eight ``kd_tx_msgq``,
``kd_flit_packer`` and ``kd_retry``. Together they hold 221,280 cells (144 macros) and 39,890.3 um2. Those
figures come from the whole design and not from a synthesis of the unit alone.

On commit 170c83e the design missed the clock by 48.6 ps at 14 endpoints (-191.0 ps in all), every one an
output of the LL verdict lanes: ``o_llv_index`` (-12.9 to -48.6 ps), ``o_llv_tag`` (-6.2 to -6.8 ps) and
``o_llv2_reason`` (-3.1 and -5.5 ps). The worst paths started at bit 1 of the slot register of
``u_link_rx.u_crc_fix`` (``o_slot``), which selected the entry of the joiner's slot tables for the CRC term
of the cycle. Synthesis drove that bit through a chain of 21 buffers, each driving up to ten loads, so the
last table read saw it 1,167 ps after the clock. The verdict logic of ``kd_ll_join`` and the verdict select
of ``kd_ll_port`` then took 290 ps, against the 1,408.1 ps that the output delay of 624.9 ps leaves.

The verdicts leave ``kd_ll_join`` and ``kd_ll_port`` without a register, because at x16 the 10 cycles from
the last beat to the verdict are all in use (``architecture.rst``). The fix therefore belongs to the
select. Since commit 7e733b2 ``kd_crc_fix`` gives the joiner the slot of the next term a cycle early, from
``stage1_slot_r``, and the joiner reads the whole table entry of that slot into a register, so the verdict
logic starts from registers. We chose this over a one-hot or copied select because it takes the table
reads out of the verdict cycle altogether, where a one-hot select bit would still drive the 147 bits of
its slot's entry. The register holds those 147 bits, and the unit grew by 2,797 cells and 275.8 um2. On
commit 5267e2e the outputs of the top level have +220.2 ps. No timing exception is taken.

The figures of the next paragraph are from the run on commit 170c83e. The worst endpoint of ``u_rs_dec`` has +92.4 ps, from the log register ``c_log_y1_r`` of fast path 0
through the status arbiter to the short flit mask of the flit buffer (``short_r``). On commit 1d72e96 the
decoder held the worst path of the design at +46.5 ps, from ``c_log_sigma_r`` to the solved mask
(``solved_r``, 35 levels), and in the run on commit 376249f its worst endpoint had +432.0 ps, before the
short idle flits. The worst endpoint of ``u_link_tx`` has +238.0 ps, from the tail pointer of class queue
2 through ``kd_pack_offer`` into its ``o_offer`` register, against +87.0 ps on commit 1d72e96. Inside the
design ``i_ll_valid`` of ``u_link_tx`` comes from a register of ``u_ll_port``, so the miss of the unit on
its own constraints on the same commit does not appear here. Hold slack before clock tree synthesis is
-17.4 ps and is not used.

The first run of the whole design missed the clock at nine endpoints in the class queues of ``u_link_tx``
(classes 4 to 7), by 8.5 to 29.7 ps, with 1,038,944 cells. Each of those paths started at the reset input:
the bridges gated their valids towards the link layer with ``i_rst_n`` (``kd_ll_port`` had
``o_tx_valid = hold_valid_r && i_rst_n``), so the reset input, with its port delay of 624.9 ps, ran through
the packer's take decision into the window registers and the read enables of the class queue RAMs. Those
valids now leave reset out. The link layer is in reset in the same cycle, so a valid that stays up in the
first cycle of reset moves nothing, and the bridges assert the valids low from the second edge in reset.
A second run gave +231.8 ps with 1,042,355 cells, a third, on the RTL of commit 682daad, gave +176.2 ps
with 1,046,801 cells and 166,374.5 um2, and a fourth, on commit 376249f, gave +217.2 ps with 1,061,284 cells
and 165,492.0 um2. Its worst path ran from the tail pointer of class queue 2 (``msg_tail_r``) through
``kd_pack_offer`` into its ``o_offer`` register (36 levels). A fifth, on commit 1d72e96, gave +46.5 ps
with 1,005,386 cells and 157,576.4 um2.

The worst decoder paths start at the log registers of the fast path and end in the status register or the
solved mask of the flit buffer, after the status arbiter. In ``kd_link_rx`` alone on commit 170c83e the
five worst paths started at the slot register of ``u_crc_fix`` and ran through the slot table reads and
the verdict logic of ``kd_ll_join`` to its verdict outputs (``o_vd2_reason``, ``o_vd_index``,
``o_vd_tag``), with +5.2 to +60.4 ps in 26 to 28 levels against the output delay of 624.9 ps. On commit
7e733b2 the worst path runs from the entry register of the joiner through both window checks to
``o_vd2_reason[0]`` (+135.8 ps, 20 levels). The other verdict outputs have +200.5 ps (``o_vd2_reason[1]``),
+558.5 ps (``o_vd_reason``), +1,222.1 ps (the valids) and +1,284.1 ps (index and tag). The entry register
itself is loaded with +971.9 ps at worst, from ``i_abort`` through the stale mark. These per-output
figures were taken with OpenSTA on the netlist of that run.

Receive unit area
-----------------

Three parts of ``kd_link_rx`` were larger than its rates need, and all three were cut:

- The write queue of each class buffer holds four lines instead of six. The first line that a beat
  completes now goes straight into the RAM when the queue is empty, so the four-line limit per class and
  flit bounds the backlog at four (``a_wq_no_overflow`` holds in ``link_rx_msgbuf``, which fills the
  buffer with beats of three lines).
- ``kd_rx_unpack`` registers each beat once less, because the segment walk reads the words in the cycle
  they leave the decoder.
- The output stage of each class buffer is the read register of its RAM, in place of a two-line
  ``kd_fifo`` behind the read. The RAM wrapper keeps its read data until the next read, so the line in
  the read register can wait there for the port, and the next read is issued in the cycle the port takes
  it. The stage holds one line instead of three (the read in flight and two FIFO lines), and a line
  reaches the port one cycle after its read instead of two. A line is still freed when its read is
  issued, so the credit loop is unchanged.

We first built the stage with one spill line behind the read register, so that a read could be issued
while a line waited. The port takes at most one line per cycle and the read follows the take in the same
cycle, so the spill line added no throughput (``stream_goodput`` gave 95.73% and 97.64% with and
without it), and we dropped it. One class buffer with the default parameters (128 lines, write queue of
four), from ``make synth UNIT=kd_rx_msgbuf`` on each form:

.. list-table::
   :header-rows: 1

   * - output stage
     - cells (macros)
     - flip-flops
     - area (um2)
     - worst setup slack (ps)
     - worst hold slack (ps)
   * - read in flight and two-line ``kd_fifo``
     - 34,397 (9)
     - 3,680
     - 6,886.0
     - +201.1
     - +37.3
   * - RAM read register and one spill line
     - 33,089 (9)
     - 3,156
     - 6,630.1
     - +239.0
     - +33.0
   * - RAM read register alone
     - 31,801 (9)
     - 2,635
     - 6,343.5
     - +335.0
     - +19.0

The read register alone saves 2,596 cells, 1,045 flip-flops and 542.5 um2 per class buffer. Eight
buffers would save about 20,800 cells and 4,300 um2, a figure scaled from the one unit run. The spill
line with its load enable and output select cost 1,288 cells and 286.6 um2. The worst setup paths of
all three runs start at ``i_frag`` and end on the write side (``ram_count_r`` in the first two, the write
data of the RAM in the third), and none of them passes through the output stage. On the same netlists, OpenSTA (``report_checks -to o_line*``) gives the
latest ``o_line`` bit at 269.0 ps after the clock with the FIFO, 329.4 ps with the spill line and
218.0 ps with the read register alone, against a required time of 1,408.1 ps. In the last form the line
leaves the macro straight for the bridge, so the bridge sees the macro's clock-to-output time.

The ``kd_link_rx`` row comes after these cuts, the refusal of flits of the previous link and the LL window
at x8. Before the cuts the unit had 397,597 cells, 68,691.6 um2 and +496.4 ps, with its worst path from
``i_dec_status[287]`` to ``u_crc_fix/term_r[55]`` (19 levels). The whole-design run on commit 376249f measures the unit inside the design with the
three-line output stage (see below). The write queue of a class there holds 2,080 flip-flops instead of
3,120, and the unpacker 2,831 instead of 3,570. The unit lost 921 um2 against the run on commit 682daad but
gained 13,715 cells, because the gates of the class buffers grew by about 11,900 cells in all and
``kd_rx_order`` (10,513 cells) and the message number window of ``kd_ll_join`` were added.

Area
----

The two tables of this section are from ``make synth UNIT=kd_adapter`` on the RTL of commit b188e6e, with
the packer split into ``kd_pack_slot`` and ``kd_pack_assembly``, ``kd_rs_bm`` split into its four stages
and the line plan of the receive class buffers. They come from its ``synth_stat.txt``, which counts the
cells of each module of the hierarchical netlist without those of the modules below it. The line plan
took ``u_link_rx`` from 382,592 cells and 63,803.1 um2 on commit 5267e2e to 317,911 cells and 57,849.3 um2,
and the whole design from 1,047,874 cells and 164,238.4 um2 to 981,226 cells and 158,158.2 um2. The
breakdown of the receive link layer further down is from the run on commit 170c83e, and that of the packer
from the run on commit 376249f and its register names. Neither was redone.
Areas are in um2 at the slow corner, before placement, so they leave out clock tree, hold and repair
buffers. Macros are counted as cells, and their area is in the row of the RAM wrapper that holds them.

.. list-table::
   :header-rows: 1

   * - instance of ``kd_adapter``
     - cells (macros)
     - area (um2)
     - share of the design
   * - ``u_link_rx``
     - 317,911 (78)
     - 57,849.3
     - 36.6%
   * - ``u_link_tx``
     - 233,197 (144)
     - 42,529.7
     - 26.9%
   * - ``u_rs_dec``
     - 208,755 (14)
     - 28,311.9
     - 17.9%
   * - ``u_axi_bridge``
     - 79,168
     - 9,901.0
     - 6.3%
   * - ``u_lane``
     - 60,879
     - 7,868.9
     - 5.0%
   * - ``u_tx_fec``
     - 39,902
     - 5,966.4
     - 3.8%
   * - ``u_stream``
     - 16,185
     - 2,063.6
     - 1.3%
   * - ``u_train``
     - 11,269
     - 1,555.8
     - 1.0%
   * - ``u_ll_port``
     - 7,297
     - 1,131.9
     - 0.7%
   * - ``u_regs``
     - 6,318
     - 928.0
     - 0.6%
   * - top level
     - 345
     - 51.9
     - 0.0%
   * - whole design
     - 981,226 (236)
     - 158,158.2
     - 100%

The 236 macros take 34,130.7 um2 (21.6%) at the areas of their Liberty files: 54 ``fakeregfile_128x64``
and 24 ``fakeregfile_32x46`` in the receive class buffers, 128 ``fakeregfile_32x46`` in the transmit class
queues and 16 ``fakeregfile_128x64`` in the replay buffer, and 8 ``fakeregfile_64x64`` and 6
``fakeregfile_32x46`` in the decoder. The 85,512 flip-flops take 31,169.1 um2 (19.7%). Every one is a
``DFFHQx4`` or, for the 5,646 falling-edge write registers of the register file wrappers, a ``DFFLQx4``,
both of 0.3645 um2, more than three times a two-input gate. The runs on commits 376249f, 1d72e96,
170c83e and 5267e2e had 83,460, 75,148, 78,431 and 84,327 flip-flops.

Every module of the netlist, largest total area first:

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - cells per instance (macros)
     - area per instance (um2)
     - share of the design
   * - ``kd_ram_1r1w``
     - 139
     - 8 to 1,683 (1 to 16 macros)
     - 95.6 to 4,704.1
     - 23.0%
   * - ``kd_rx_msgbuf``
     - 8
     - 23,024 to 24,096
     - 2,999.1 to 3,141.2
     - 15.7%
   * - ``kd_tx_msgq``
     - 8
     - 16,659 to 16,790
     - 1,777.9 to 1,790.2
     - 9.0%
   * - ``kd_rs_bm_stage``
     - 4
     - 18,865 to 18,893
     - 2,231.3 to 2,259.2
     - 5.7%
   * - ``kd_fifo``
     - 3
     - 5,059 to 20,272
     - 773.2 to 2,823.8
     - 2.8%
   * - ``kd_rs_fast``
     - 2
     - 18,106 to 18,927
     - 2,046.0 to 2,127.3
     - 2.6%
   * - ``kd_rs_enc``
     - 2
     - 13,516 to 13,544
     - 2,024.6 to 2,042.4
     - 2.6%
   * - ``kd_rs_chien``
     - 1
     - 28,081
     - 3,712.7
     - 2.3%
   * - ``kd_pack_assembly``
     - 1
     - 26,053
     - 3,356.2
     - 2.1%
   * - ``kd_axi_otab``
     - 2
     - 12,928 to 13,293
     - 1,636.9 to 1,668.2
     - 2.1%
   * - ``kd_rx_unpack``
     - 1
     - 27,607
     - 3,287.2
     - 2.1%
   * - ``kd_pack_beat``
     - 2
     - 15,036 to 15,044
     - 1,559.8 to 1,570.1
     - 2.0%
   * - ``kd_crc32_beat``
     - 2
     - 10,593
     - 1,549.2
     - 2.0%
   * - ``kd_ll_join``
     - 1
     - 24,896
     - 3,059.9
     - 1.9%
   * - ``kd_rs_forney``
     - 1
     - 26,307
     - 3,041.2
     - 1.9%
   * - ``kd_pack_plan``
     - 1
     - 21,773
     - 3,033.5
     - 1.9%
   * - ``kd_crc_fix``
     - 1
     - 26,299
     - 2,980.0
     - 1.9%
   * - ``kd_rs_syndrome``
     - 1
     - 17,762
     - 2,820.4
     - 1.8%
   * - ``kd_axi_unpack``
     - 2
     - 9,901 to 11,688
     - 1,243.0 to 1,338.5
     - 1.6%
   * - ``kd_deskew``
     - 1
     - 14,479
     - 2,571.4
     - 1.6%
   * - ``kd_lane_rx``
     - 1
     - 21,620
     - 2,445.6
     - 1.5%
   * - ``kd_axi_pack``
     - 2
     - 8,966 to 9,489
     - 1,089.3 to 1,170.1
     - 1.4%
   * - ``kd_lane_tx``
     - 1
     - 18,935
     - 2,135.1
     - 1.3%
   * - ``kd_rs_flitbuf``
     - 1
     - 11,933
     - 1,535.4
     - 1.0%
   * - ``kd_rs_dec``
     - 1
     - 11,588
     - 1,529.9
     - 1.0%
   * - ``kd_rx_order``
     - 1
     - 10,685
     - 1,441.5
     - 0.9%
   * - ``kd_ll_port``
     - 1
     - 7,297
     - 1,131.9
     - 0.7%
   * - ``kd_rx_line_plan``
     - 1
     - 6,841
     - 1,023.8
     - 0.6%
   * - ``kd_axi_mgr``
     - 1
     - 6,797
     - 937.1
     - 0.6%
   * - ``kd_regs``
     - 1
     - 6,318
     - 928.0
     - 0.6%
   * - ``kd_axi_sub``
     - 1
     - 6,106
     - 817.9
     - 0.5%
   * - ``kd_pack_offer``
     - 1
     - 6,821
     - 794.5
     - 0.5%
   * - ``kd_lane_err``
     - 1
     - 5,845
     - 716.8
     - 0.5%
   * - ``kd_stream``
     - 1
     - 6,067
     - 517.2
     - 0.3%
   * - ``kd_train_repair``
     - 1
     - 3,573
     - 486.6
     - 0.3%
   * - ``kd_train_lanes``
     - 1
     - 3,689
     - 469.3
     - 0.3%
   * - ``kd_retry``
     - 1
     - 3,412
     - 449.9
     - 0.3%
   * - ``kd_sideband``
     - 1
     - 2,654
     - 416.3
     - 0.3%
   * - ``kd_pack_slot``
     - 1
     - 3,562
     - 392.0
     - 0.2%
   * - ``kd_tx_fec``
     - 1
     - 2,249
     - 350.2
     - 0.2%
   * - ``kd_train``
     - 1
     - 1,353
     - 183.5
     - 0.1%
   * - ``kd_credit_report``
     - 1
     - 1,183
     - 165.4
     - 0.1%
   * - ``kd_adapter``
     - 1
     - 345
     - 51.9
     - 0.0%

Synthesis flattens small modules into their parents. ``kd_link_rx``, ``kd_link_tx``, ``kd_lane``,
``kd_axi_bridge``, ``kd_crc_rx`` and the like left only their glue in the top level or the parent.

What makes the receive link layer large
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the run on commit 376249f ``u_link_rx`` held 401,221 cells, 41% of the design, and on commit 1d72e96,
with the output stage of each class buffer in the read register of its RAM, 357,027 cells (38.3%). On
commit 170c83e, with the LL window at x8, the refusal of flits of the previous link and the final copy
queue of eight entries, it holds 381,331 cells and 63,637.7 um2 (39.5%). Its parts in that run:

.. list-table::
   :header-rows: 1

   * - part
     - cells
     - flip-flops
     - area (um2)
   * - eight class buffers (``kd_rx_msgbuf``, without RAM)
     - 261,346
     - 21,068
     - 31,660.7
   * - their line RAMs (``kd_ram_1r1w``, 78 macros)
     - 94
     - 0
     - 16,838.8
   * - ``kd_rx_unpack``
     - 28,648
     - 2,848
     - 3,481.1
   * - ``kd_crc_fix``
     - 25,894
     - 1,031
     - 2,922.1
   * - ``kd_ll_join``
     - 23,799
     - 2,681
     - 2,920.6
   * - its final copy FIFO (``kd_fifo``, eight entries)
     - 20,272
     - 3,749
     - 2,823.8
   * - ``kd_crc32_beat`` (raw CRC)
     - 10,593
     - 66
     - 1,549.2
   * - ``kd_rx_order``
     - 10,685
     - 1,721
     - 1,441.5

The class buffers dominate: 32,680 cells per class with its RAM, 261,440 in all, 69% of the cells and 76%
of the area of the unit. Before the line plan each class repeated the whole path from the three fragments
of a beat to its line RAM, although a beat carries at most three fragments in all:

- Registers (counted in the netlist): a write queue of four 520-bit lines (``wq_r``, 2,080 flip-flops) and
  the open line (``open_line_r``, 512), of the 2,635 flip-flops of a class (2,629 in the two classes of 32
  lines). That is 21,068 flip-flops in the unit, 64% of its flip-flops and 7,679.3 um2.
- Selects (estimated from the RTL and the cell mix, because the mapped gates carry no register names):
  the pick of up to two of the three fragments (two 512-bit three-way selects), two chained merges into the
  open line, three 520-bit write lanes from four candidates, the input select of each write queue bit, the
  four-way read select towards the RAM and the select of the direct write that bypasses the queue.
  Together with 3,739 to 4,256 buffers for their fan-out they make the 30,000 gates of each
  ``kd_rx_msgbuf`` beyond its registers. In class 0 the cell mix is led by ``AO21x1`` (4,143), ``OA21x2``
  (2,827), ``OA211x2`` (2,475) and ``AND2x2`` (1,995).

Cutting the write queue from six lines to four removed 1,040 flip-flops per class, but the gates of a class
buffer grew by about 1,500, so a class is now about 270 um2 smaller and has more cells than before.

The line plan (``architecture.rst``) moved the fragment select, the two merges and the write lanes of
every class onto 2-bit word sources in ``kd_rx_unpack``. Each class buffer keeps its fragment pick and
builds its open line, the line of the direct RAM write and each write queue entry with one three-way word
select per destination, the queue entry choosing its lane on the word sources. Both sides were measured
with ``make synth``, before the plan on commit 7eb534c (``kd_rx_unpack`` on commit ef3311b, whose receive
RTL is the same) and on the RTL with the plan:

.. list-table::
   :header-rows: 1

   * - unit
     - cells before
     - cells with the plan
     - area before (um2)
     - area with the plan (um2)
     - worst setup slack before and with the plan (ps)
   * - ``kd_rx_msgbuf`` (128 lines, six classes)
     - 31,801
     - 25,387
     - 6,343.5
     - 5,634.2
     - +335.0, +710.7
   * - ``kd_rx_msgbuf.rreq`` (32 lines, two classes)
     - 32,988
     - 24,500
     - 5,041.9
     - 4,138.1
     - -8.7, +540.1
   * - ``kd_rx_unpack``
     - 28,963
     - 34,710
     - 3,518.6
     - 4,331.4
     - +240.7, +272.8

Over the eight buffers and the unpacker that is 49,713 cells and 5,250.6 um2 less, 13% of the cells and
8% of the area of ``kd_link_rx`` on commit 170c83e, against the 80,000 cells and 7,500 um2 we had
estimated from the RTL. The plan with its 1,288-bit register costs 5,747 cells in the unpacker. A first
form of the buffer built its three completed lines as data and then shifted them into the queue. It gave
29,829 and 35,649 cells (6,120.4 and 5,252.3 um2), so over the eight buffers and the unpacker only 763
cells and 105.0 um2 less. The two buffer sizes map their selects very differently without ``abc``
(``OR2x2`` 4,799 and 5,466 in that form, 868 in the 32-line buffer before), so the figure of one buffer
can move by a few thousand cells with the structure alone.

The plan also gains setup margin. The worst path of each buffer now starts at the plan register, and the
32-line buffer, whose path from ``i_frag`` to ``ram_count_r`` missed by 8.7 ps, passes. The worst path of
the unpacker runs from ``i_slot_deliver`` through the fragment picks into the plan register. ``make synth
UNIT=kd_link_rx`` has not been run on the plan.

The plan register could carry the sources of the first lane and of the open line only, about 600 bits,
with the other two lanes packed in the buffers. That was not built.

``kd_rx_unpack`` carries the beat through two pipeline stages (``b_beat_r``, ``c_beat_r``, 1,024
flip-flops) and registers three fragments rotated to their line position (``o_frag_data``, 1,536), after
three 16-word rotators. ``kd_crc_fix`` looks up its 256-entry, 32-bit correction table eight times per
cycle in logic. ``kd_ll_join`` keeps the raw window words 32 and 33 of every decoder
slot (``win_r``, 1,024 flip-flops), and its final copy FIFO holds eight 466-bit entries (3,728 flip-flops).
``kd_rx_order`` holds 1,721 flip-flops, among them its own copy of the raw headers and CRC differences.

What makes the flit packer large
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the run on commit 376249f ``u_link_tx.u_packer`` held 96,182 cells (11,448.3 um2, 6.9% of the design).
On commit 1d72e96, with the word rotation, it held 83,752 cells (10,218.0 um2, 6.5%), and on commit
170c83e, with the LL window at x8, it holds 86,971 cells (10,591.7 um2, 6.6%), of which 29,223 are in
``kd_flit_packer`` itself. Its parts on commit 376249f:

.. list-table::
   :header-rows: 1

   * - part
     - cells
     - flip-flops
     - area (um2)
   * - ``kd_flit_packer`` itself
     - 41,404
     - 1,657
     - 4,871.1
   * - ``kd_pack_plan``
     - 18,522
     - 3,739
     - 2,665.1
   * - ``kd_pack_beat`` for a flit without LL (``u_beat``)
     - 14,337
     - 0
     - 1,496.4
   * - ``kd_pack_beat`` for a flit with LL in beat 0 (``u_beat_ll``)
     - 14,158
     - 0
     - 1,483.1
   * - ``kd_pack_offer``
     - 6,578
     - 352
     - 767.2
   * - ``kd_credit_report``
     - 1,183
     - 175
     - 165.4

- The bulk words of a beat take most of ``kd_flit_packer`` itself. Three class selects pick the 512-bit
  window of the continuation and of the two new segments from the eight class queues, and three one-hot
  16-way word selects move each window word to its place in the beat (16 output words, three sources, 32
  bits). The module holds 24,806 AND-OR cells (``AO32`` 10,208, ``AO22`` 8,140, ``OR4`` 4,626, ``AO222``
  977, ``AO221`` 855) and 8,138 ``BUFx2`` for the fan-out of every window word to 16 output words, about
  33,000 of its 39,700 gates. Its largest registers are the output beat (``o_beat``, 512), the copy of the
  LL message (``ll_data_r``, 448) and the per-word class selects (``cont_sel_r``, ``seg1_sel_r``,
  ``seg2_sel_r``, 384). The word selects have since been replaced by one rotation per source, the first of the
  cuts below.
- The planner runs twice, once for a flit without LL and once for a flit with LL in beat 0: two
  ``kd_pack_beat`` (28,495 cells), two copies of the planner state (``g_variant``, 2,566 flip-flops in
  ``kd_pack_plan``) and two plan outputs (``o_plan``, 464, and ``o_plan_ll``, 348).

In the run on commit 376249f the packer is within 1% of its size in the run on commit 682daad (95,250
cells), with its word selects and its two planner variants unchanged. The logic of ``kd_flit_packer``
itself has since moved into ``kd_pack_slot`` and ``kd_pack_assembly`` (see Layout results).

Cuts
~~~~

The packer row and the two built rows of ``kd_rx_msgbuf`` were measured with ``make synth
UNIT=kd_flit_packer``, ``make synth UNIT=kd_rx_msgbuf`` and, for the line plan, ``make synth
UNIT=kd_rx_msgbuf.rreq`` and ``make synth UNIT=kd_rx_unpack`` on the RTL before and after each change. The other
savings are estimates from the counts of the run on commit 682daad and the RTL, not synthesis runs. The
counts of the units concerned have changed by less than 3% since.

.. list-table::
   :header-rows: 1

   * - unit and change
     - saving
     - cost
   * - ``kd_flit_packer`` (built, before its own logic was split into ``kd_pack_slot`` and
       ``kd_pack_assembly``, where the rotations now sit): one rotation per source in place of the one-hot
       16-way word selects.
       Every word of one source moves by the same amount (the first word for the continuation, the header
       position plus one less the base for a segment), so three 4-bit amounts replace the 16 word indices.
       The amounts are registered from the plan a cycle ahead, as the word indices were, in the form of
       one-hot selects of their two base-4 digits, and each source is rotated in two 4:1 AND-OR stages.
     - measured, module alone: 40,496 to 29,174 cells and 4,901.4 to 3,665.4 um2 (28% and 25%). With
       its submodules: 94,710 to 83,201 cells and 11,420.9 to 10,161.0 um2.
     - none in function or latency. Worst setup slack of the endpoints of the module itself +349.2 ps
       before and +345.9 ps after. The worst of the unit is in ``u_plan.u_offer`` (+265.5 and +336.3 ps),
       whose RTL did not change.
   * - ``kd_rx_msgbuf``: the read data of the RAM wrapper, which holds it until the next read, as the
       whole output stage (built)
     - 2,596 cells and 542.5 um2 per class, measured with ``make synth UNIT=kd_rx_msgbuf`` (estimated at
       2,700 cells and 330 um2 for a form that kept one FIFO line)
     - the stage holds one line instead of three, outside the credited space
   * - ``kd_rx_msgbuf`` (built): one line plan for the eight classes on 2-bit word sources in
       ``kd_rx_unpack``, in place of eight copies of the select, merge and lanes on data. The form with
       the open lines held centrally and read eight ways in each of three steps was not built, because it
       keeps the merges and lanes on data and adds the eight-way reads.
     - measured: 49,713 cells and 5,250.6 um2 over the eight buffers and the unpacker (table above),
       against about 60,000 cells and 6,500 um2 estimated for the central form. In the whole design
       ``u_link_rx`` lost 64,681 cells and 5,953.8 um2 (commits 5267e2e and b188e6e)
     - none in function or latency. Slack of the 32-line buffer from -8.7 to +540.1 ps, of the unpacker
       from +240.7 to +272.8 ps
   * - ``kd_pack_plan``: drop the planner variant for a flit with LL in beat 0
     - about 19,000 cells and 2,400 um2 (20% of the packer)
     - an LL message that arrives after the plan forces a new plan or waits a flit, which moves LL latency
       (13 cycles against the target of 14) or bulk throughput
   * - ``kd_rx_msgbuf``: a line RAM in two banks (even and odd lines) so that two lines are written per
       cycle, and a write queue of two lines
     - about 7,000 cells and 1,000 um2 per class in logic
     - 18 ``fakeregfile_64x64`` (4,127.8 um2) in place of 9 ``fakeregfile_128x64`` (2,476.7 um2) per
       128-line class, and a second set of 32-line macros for the two small classes, so the area grows
   * - ``kd_pack_assembly``: read the LL message from the holding register of the LL port instead of a copy
     - about 900 cells and 220 um2
     - the port takes its next message a cycle later

The rotation was first built as four 2:1 stages on the 4-bit amounts. Its 6,144 select bits came out as
about 9,600 cells (the growth of ``AND2``, ``AO21``, ``OA21``, ``OA211`` and ``OR2``), and the module
as 32,922 cells and 3,812.7 um2. The one-hot 4:1 stages are AND-OR terms like the class selects in front
of them, which are unchanged, and ``AO22`` is again the most common cell of the module (11,034). The
saving still falls short of the estimate of about 15,000 cells. The submodules, whose RTL did not change,
came out at 54,214, 55,391 and 54,027 cells in the three runs (before, 2:1 stages, 4:1 stages).

The two-bank RAM saves cells but costs more macro area than it saves.

Gate-level results
------------------

.. list-table::
   :header-rows: 1

   * - module
     - netlist
     - control outputs
     - result
   * - ``kd_regs``
     - ``make synth UNIT=kd_regs``
     - all 12 outputs
     - every bit known in the last two reset cycles and the 64 after
   * - ``kd_rs_dec``
     - ``make synth UNIT=kd_rs_dec``
     - ``o_status_valid``, ``o_beat_valid``, ``o_idle``
     - known; the four qualified data outputs hold X until a flit arrives
   * - ``kd_link_rx``
     - ``make synth UNIT=kd_link_rx`` on commit 170c83e
     - the 17 valid, event, local ack, freed count, idle and drained outputs
     - known in all 1,122 samples; the 18 qualified data outputs hold X
   * - ``kd_tx_fec``
     - synthesis step of ``make pnr UNIT=kd_tx_fec``
     - ``o_beat_valid``
     - known; the three qualified data outputs hold X
   * - ``kd_retry``
     - ``make synth UNIT=kd_retry`` on commit 9b41ef4
     - the 8 event, sequence, hold and replay valid outputs
     - known in all 528 samples; ``o_rp_data``, ``o_rp_end`` and ``o_rp_ll`` hold X
   * - ``kd_adapter``
     - ``make synth UNIT=kd_adapter`` on commits 170c83e and b188e6e
     - the 22 valid, ready, response, interrupt and link outputs and ``o_phy_tx_data``
     - known in all 1,518 samples on both; 2,838 samples of the qualified data outputs hold X

Every figure is from ``make gatesim UNIT=<module>``. The ``kd_tx_fec`` netlist came from the layout run and
was passed with ``KD_NETLIST``. The outputs that the check treats as data are listed with a reason each in
``syn/gatesim_data.txt``. Every one of them is qualified by a valid output that was checked, apart from
``o_rp_data`` of ``kd_retry``, which answers a read that the packer requests with ``i_rp_rd_en``.

The reset check of the whole design needs more than 9.5 GB of virtual memory in Icarus. It ran out of
memory under limits of 5 and 9.5 GB and passed under 14 GB on the netlist of commit 682daad. On the netlist
of commit 1d72e96 it passed in 4 minutes 38 seconds with no limit, and the Icarus compiler reached 10.0 GB
resident (``/usr/bin/time -v``). On the netlist of commit 170c83e the first run failed: the four fields of
the window verdict lane (``o_llv2_index``, ``o_llv2_tag``, ``o_llv2_commit``, ``o_llv2_reason``) were
unknown from the last two reset cycles on, because ``syn/gatesim_data.txt`` did not yet list them beside
those of the first lane. They are loaded only with ``o_llv2_valid``, which was known in every sample, and
are now listed with that reason. The second run passed in 4 minutes at 10.1 GB resident. On the netlist of commit b188e6e it passed in 3 minutes
17 seconds at up to 10.0 GB resident.

Tests on a netlist
------------------

``make netsim UNIT=<module> TEST=<test>`` runs tests of ``dv/tests.list`` in Verilator with the netlist of
``make synth UNIT=<module>`` in place of the unit's RTL, as ``verification.rst`` describes. With
``FROM=<module>`` the instance of ``UNIT`` is taken out of the netlist of ``make synth UNIT=<module>``
instead: ``syn/netsim.py`` writes its module and every module below it to
``build/netsim/<unit>_in_<module>/``, renames the module to ``UNIT`` and builds the test with it in place of
the unit's RTL. The rest of the design stays RTL.

``tb_top`` elaborates on a netlist of the whole design. Every reference by hierarchical name into
``kd_adapter`` sits under ``ifndef KD_NETSIM``, which ``syn/netsim.py`` defines for every netlist build. A
netlist run leaves out:

- the credit loop and slot space probes of ``tb_credit_loop.svh``, with the stage budget checks of
  ``stream_goodput``,
- the AXI drain and hold checks of ``tb_drain_check.svh`` and ``tb_hold_check.svh``, which need the internal
  ``link_down`` of each adapter (it is not the inverse of ``o_link_up`` during training and retrain),
- the cover points sampled from wires inside the adapters, and the check there that no control flit carries
  the LL bit.

The scoreboard, the reset checks at the ports, the lane model and the cover points sampled at the ports and
in the lane model run as on the RTL. We ran ``e2e_basic``, ``ll_cut``, ``fec16_storm.req`` and
``stream_goodput`` with ``make test`` before and after the change. Their logs are identical apart from
the simulator's CPU time line, including every ``RESULT`` line and the credit loop table of
``stream_goodput``. The covergroup bins of the first three have the same counts before and after (19, 10 and
17 of the 61 bins hit). ``stream_goodput`` is a listed known failure and writes no coverage file. ``make
coverage`` was not run after the change, because it needs a complete ``make test`` run.

The first attempt was ``make netsim UNIT=kd_adapter TEST=e2e_basic BUILD_JOBS=1`` on the netlist of commit
376249f (1,061,284 cells, a 135 MB Verilog file).
``syn/netsim.py`` replaced only ``rtl/kd_adapter.sv``, because every other module of the netlist carries its
instance path in its name. Verilator read and elaborated ``tb_top`` with both adapters from the netlist
without an error (its log holds 56 ``TIMESCALEMOD`` and 3 ``SIDEEFFECT`` warnings). It then ran on one thread
at a flat 10.6 GiB resident (peak 10.7 GiB virtual) and had written no C++ file after 28 minutes. We stopped
the build there, unfinished, because an OpenROAD process of 14.4 GB shared the machine, free memory had fallen
to 0.4 GB and 5.1 GiB of the Verilator process had gone to swap. The C++ compile of the generated model, which
comes after this step, was never reached, and its time and memory are unknown.

Verilator flattens the design before it optimizes it, and on a netlist its run time grows much faster than
the cell count. We measured this with ``verilator --cc`` on the ``kd_tx_fec`` netlist alone (39,828 cells,
no C++ compile) with the X settings of ``make test``. The machine had a load average of 24 to 33 on 8 cores,
so the times are rough:

.. list-table::
   :header-rows: 1

   * - settings
     - wall time (s)
     - largest resident size (MB)
     - C++ written (MB, 10^6 bytes)
   * - ``-O3``, as ``make test``
     - 432
     - 624
     - 36
   * - ``-O0``
     - 389
     - 947
     - 155
   * - ``-O3 -fno-dfg``
     - 487
     - 617
     - 39
   * - ``-O3 -fno-inline``
     - 368
     - 795
     - 54
   * - ``-O3``, the three submodules as hierarchical blocks, two jobs
     - 162
     - 341
     - 41

With ``--stats``, the inlining pass took 309 s of 381 s. With ``-fno-inline``, the scope and name
resolution passes took 273 s instead. ``kd_crc32_beat`` alone (10,545 cells) took 40 s, with 8.5 s of
inlining. Lower optimization and fewer passes therefore help little, and ``-O0`` costs memory. A
hierarchical block is verilated on its own, so the cost grows with the largest block and not with the whole
netlist. The blocks of the table took 20 to 40 s of CPU time each and the top level 3.5 s.

The second attempt used Verilator's own hierarchical build (``--hierarchical``), with every netlist
module of at least ``NETSIM_BLOCKS`` cells marked as a hierarchical block. ``make netsim UNIT=kd_tx_fec
TEST=fec_tx SEED=1 BUILD_JOBS=2 NETSIM_BLOCKS=5000`` passed that way (three blocks, build 12 minutes on the
loaded machine, largest process 346 MB).

On the whole design, ``make netsim UNIT=kd_adapter TEST=e2e_basic SEED=1 BUILD_JOBS=2 NETSIM_BLOCKS=5000``
with ``KD_NETLIST`` at the netlist of commit 1d72e96 did not complete either. ``syn/netsim.py`` split the
netlist into 202 modules and marked 55 of them as blocks. Verilator read ``tb_top`` with both adapters,
planned the blocks and started the first two in about four minutes, at up to 9.6 GB resident. Each block
run then reached 5.4 GB. Verilator verilates a hierarchical block with the whole file list of the test, and
the testbench files in it instantiate ``kd_adapter``, so every block, small or large, loaded the whole
netlist from the library folder. We stopped the build after seven
minutes, before any block had finished and before any C++ was compiled, because swap had reached 14.7 of
16 GB beside the gate-level check of the whole design and the jobs of others.

``make netsim NETSIM_BLOCKS=<cells>`` now builds every block as a Verilator library of its own
(``--lib-create``), so that a block reads only its own modules:

- ``syn/netsim.py`` writes every module of the netlist to its own file under
  ``build/netsim/<unit>/netlist/`` and renames the escaped module names to plain identifiers, because a
  library is named after its module.
- Every module of at least that many cells is a block. Its rule in ``build/netsim/<unit>/blocks.mk`` runs
  Verilator with the flags of ``make test`` on the block's own module file, the wrappers of the blocks below
  it and the cell and macro models. Its smaller submodules come from the netlist folder (``-y``).
- ``make -j BUILD_JOBS`` runs these rules before the test build, with one C++ job per block. A block is
  built again only when one of its files changes.
- The test build reads the wrapper of each block under the unit in place of its modules and links the
  libraries.

The testbench is never part of a block build, so no block sees ``kd_adapter``. Passing the testbench files
as a library (``-v``) to the hierarchical build had not helped, because in a small trial Verilator still
loaded every module that a library module instantiates. The default, ``NETSIM_BLOCKS=0``, keeps the flat
build of the first attempt.

We ran the two smaller cases on netlists of commit ef3311b. In the second, both adapters of ``tb_top``
take the ``kd_link_tx`` netlist, whose blocks sit three deep (``kd_flit_packer`` holds ``kd_pack_plan``,
which holds ``kd_pack_offer`` and both ``kd_pack_beat``). A block took 27 to 143 s, of which Verilator itself
used 5 to 25 s and the C++ build the rest, at a load average of 13 to 16 on 8 cores.

.. list-table::
   :header-rows: 1

   * - ``make netsim``
     - netlist (cells)
     - blocks
     - wall time
     - largest process
     - result
   * - ``UNIT=kd_tx_fec TEST=fec_tx SEED=1 BUILD_JOBS=2 NETSIM_BLOCKS=5000``
     - ``kd_tx_fec`` (39,828)
     - 3
     - 2 min 52 s
     - 0.54 GB
     - pass
   * - ``UNIT=kd_link_tx TEST=e2e_basic SEED=1 BUILD_JOBS=2 NETSIM_BLOCKS=5000``
     - ``kd_link_tx`` (234,068)
     - 13
     - 14 min 42 s in two starts, of which 5 min 35 s for ``tb_top``
     - 1.9 GB (``tb_top`` build)
     - pass, 22,360 cycles in 13 s

The wall times include the test build and run. The first start of the ``kd_link_tx`` run stopped on an error
of the makefile after eight blocks, which was fixed before the second start.

The third attempt on the whole design passed: ``make netsim UNIT=kd_adapter TEST=e2e_basic SEED=1
BUILD_JOBS=2 NETSIM_BLOCKS=5000`` with ``KD_NETLIST`` at the netlist of commit 7eb534c (1,048,640 cells) in
both adapters of ``tb_top``. The testbench, the cell models and the macro models came from commit ef3311b,
and 7eb534c changes none of them. ``syn/netsim.py`` split the netlist into 202 modules, of which 55 became blocks
with 1,022,471 cells between them. ``kd_adapter`` itself holds 345 cells, and 26,169 cells sit in modules
below the block size. Every block read its own modules alone.

.. list-table::
   :header-rows: 1

   * - step
     - wall time
     - memory (Verilator's report)
   * - 55 block libraries, two at a time
     - about 47 min in four starts (below)
     - 1.12 GB at most (``kd_rs_bm``, 77,376 cells, 438 s)
   * - ``tb_top`` build
     - 96 s
     - 0.83 GB
   * - ``e2e_basic``, 22,360 cycles
     - 87 s
     - 91 MB

The test passed with 0 errors. Its log up to the pass line (44 lines, with every counter, scoreboard line
and the cycle count) is the same as that of the run with only the ``kd_link_tx`` netlist above. The build log of ``tb_top``
holds 64 ``TIMESCALEMOD``, 18 ``UNOPTFLAT``, 3 ``SIDEEFFECT`` and 1 ``SYMRSVDWORD`` warnings. A block other
than ``kd_rs_bm`` took 31 to 203 s.

Two or three layouts and a whole-design synthesis shared the machine, so we ran the build under a limit of
9 GB of virtual memory per process and stopped it whenever swap use on the machine passed 8 GB. That
happened three times, after 16, 12 and 8 minutes of building, while no process of the build exceeded
1.2 GB. We resumed it each time by running ``blocks.mk`` and the test runner on the files that
``syn/netsim.py`` had written, and make kept the libraries already built. The last start built the
remaining 23 blocks in 11 minutes and then ran the test.

We then ran three more tests on the same build, through the test runner with a test list of the form that
``syn/netsim.py`` writes, two at a time (3 min 33 s in all, largest process 0.10 GB). All three passed with
the figures that the README gives for the RTL:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - cycles
     - run (s)
     - result
   * - ``fec16_storm.req``
     - 3, ``PHY_DLY=32``
     - 22,485
     - 114
     - pass, verdicts within 10 cycles (two errors) and 24 cycles (any correctable pattern)
   * - ``mode_walk.req``
     - 5
     - 32,251
     - 149
     - pass, longest switch gap 48 cycles
   * - ``ll_cut``
     - 11
     - 21,696
     - 99
     - pass, LL latency 13 cycles, verdict 10 cycles

Layout results
--------------

Every unit of up to about 60,000 cells is laid out whole, and each larger unit by its sub-modules, each
distinct module once and each class queue or class buffer once per parameter set. Every run uses the one
``config.mk`` and ``constraint.sdc``. The glue between the sub-modules of a split unit, and the paths
between units, are timed only in the whole-design synthesis (``make synth UNIT=kd_adapter``), before
placement. Cell counts in the plan below are from the hierarchy of the whole-design synthesis on commit
1d72e96 and include the submodules. Synthesis flattens the glue of ``kd_link_rx`` and ``kd_link_tx`` into
the top level, so their counts cover their modules only.

The pins of the plan are the port bits of each module on the RTL of commit 170c83e, the clock included.
Before a run we check that they fit the die edge. The IO placer puts a pin on every second track of M4
and M5, one slot per 99 nm of edge (2,028 slots on the 50.1 um die of ``kd_regs``), and the die edge grows
with the square root of the cell area over the utilization. At 40% every module has at least 1.6 times its
pins in slots, except six with their own settings in ``config.mk``: ``kd_stream``, ``kd_ll_port``
(about 1.4 times at 20%), ``kd_axi_mgr`` (about 1.35 times at 40% and 1.55 times at 30%), the whole
``kd_flit_packer`` (0.97 times at 40% on M4 and M5), and ``kd_pack_assembly`` and ``kd_pack_slot`` (0.64
and 0.76 times at 40% on M4 and M5). The pins of these two are counted on commit 446e3a5.

.. list-table::
   :header-rows: 1

   * - module
     - part of
     - cells
     - pins
     - state
   * - ``kd_regs``
     - whole
     - 6,646
     - 324
     - pass on commit 170c83e
   * - ``kd_ll_port``
     - whole
     - 6,688
     - 2,286
     - pass on commit 50b39d8 (final copy start cycles);
       passed before on f42071e and 376249f
   * - ``kd_train``
     - whole
     - 11,512
     - 507
     - pass on commit 1d72e96
   * - ``kd_stream``
     - whole
     - 16,209
     - 5,343
     - pass on commit cf8b963 (second attempt, RTL of 1d72e96)
   * - ``kd_tx_fec``
     - whole
     - 39,935
     - 1,036
     - miss after two attempts (below), laid out by its
       sub-modules instead
   * - ``kd_rs_enc``
     - ``kd_tx_fec``, one for both codewords
     - 13,540
     - 407
     - pass on commit 1aaa0b4 with the port budgets of
       ``kd_tx_fec``; missed after global routing on a7fcf08
       without them (below)
   * - ``kd_crc32_beat``
     - ``kd_tx_fec`` and ``kd_crc_rx``
     - 10,593
     - 551
     - laid out inside ``kd_crc_rx`` (pass on commit 170c83e)
   * - ``kd_lane_rx``
     - ``kd_lane``
     - 21,588
     - 1,305
     - pass on commit 47a7756 with the tap flag; not finished
       before on bd84475 and 50b39d8 (both stopped in detailed
       routing)
   * - ``kd_lane_tx``
     - ``kd_lane``
     - 18,956
     - 1,187
     - not finished on commit 170c83e (stopped in detailed
       routing)
   * - ``kd_deskew``
     - ``kd_lane``
     - 14,319
     - 1,194
     - pass on commit f684096 (second attempt, RTL of 170c83e)
   * - ``kd_lane_err``
     - ``kd_lane``
     - 5,889
     - 460
     - pass on commit 1d72e96
   * - ``kd_axi_mgr``
     - ``kd_axi_bridge``
     - 28,261
     - 2,873
     - not finished on commit f42071e: the kernel ended detailed
       routing twice for lack of memory (+49.2 ps after global
       routing)
   * - ``kd_axi_sub``
     - ``kd_axi_bridge``
     - 51,715
     - 2,874
     - not run
   * - ``kd_tx_msgq``
     - ``kd_link_tx``, one for all eight
     - 16,179
     - 1,090
     - pass on commit 1b18226
   * - ``kd_retry``
     - ``kd_link_tx``
     - 4,575 (16 register files)
     - 1,139
     - pass on commit f42071e, with every write enable on the
       rising edge; passed before on c7d15cd (fourth attempt,
       hold repair aims at 40 ps), the earlier three failed hold
       (below)
   * - ``kd_pack_plan``
     - ``kd_link_tx``
     - 53,387
     - 1,599
     - not run
   * - ``kd_credit_report``
     - ``kd_link_tx``
     - 1,183
     - 79
     - pass on commit 1d72e96
   * - ``kd_pack_slot``
     - ``kd_link_tx``
     - 3,413 (``make synth`` of the module, commit 446e3a5)
     - 1,587
     - pass on commit 024ee13; passed before on 4b4f047
   * - ``kd_pack_assembly``
     - ``kd_link_tx``
     - 26,888 (``make synth`` of the module, commit 446e3a5)
     - 5,835
     - not finished on commit 4b4f047 (stopped in detailed
       routing)
   * - ``kd_rx_msgbuf``
     - ``kd_link_rx``, 128 lines, one for six classes
     - 30,825 to 33,696
     - 2,132
     - not run
   * - ``kd_rx_msgbuf.rreq``
     - ``kd_link_rx``, 32 lines, one for two classes
     - 33,417 and 34,743
     - 2,132
     - not run
   * - ``kd_rx_unpack``
     - ``kd_link_rx``
     - 28,673
     - 2,379
     - not run
   * - ``kd_crc_fix``
     - ``kd_link_rx``
     - 26,064
     - 364
     - not finished on commit ef3311b (stopped in detailed
       routing)
   * - ``kd_ll_join``
     - ``kd_link_rx``
     - 20,143 with its FIFO
     - 1,812
     - missed setup after clock tree synthesis on commits
       170c83e and ef3311b (below); with the port budgets of
       its place in the design (commit 8d2d204) not run
   * - ``kd_crc_rx``
     - ``kd_link_rx``
     - 10,557 in ``kd_crc32_beat``
     - 586
     - pass on commit 170c83e
   * - ``kd_rx_order``
     - ``kd_link_rx``
     - 10,525
     - 577
     - pass on commit edb9ddf (flits ahead of the own link-up),
       and before on 170c83e
   * - ``kd_rs_syndrome``
     - ``kd_rs_dec``
     - 17,718
     - 774
     - pass on commit 170c83e
   * - ``kd_rs_fast``
     - ``kd_rs_dec``, one for both
     - 18,340
     - 262
     - not run
   * - ``kd_rs_chien``
     - ``kd_rs_dec``
     - 27,995
     - 882
     - pass on commit ef3311b; its m register left with the
       three-stage solver, which has not been laid out
   * - ``kd_rs_forney``
     - ``kd_rs_dec``
     - 26,324
     - 870
     - not run
   * - ``kd_rs_flitbuf``
     - ``kd_rs_dec``
     - 11,944 (14 register files)
     - 1,341
     - pass on commit ef3311b (third attempt, falling-edge
       write port); the error list RAM and every write enable
       launch on the rising edge since commit 5267e2e, which has
       not been laid out
   * - ``kd_rs_bm_stage``
     - ``kd_rs_bm`` in ``kd_rs_dec``, stage 0 (two iterations per cycle)
     - 18,391 (four-stage solver)
     - 862
     - pass on commit 26ea14e with two iterations per cycle in
       stages 0 and 1 of the four-stage solver; not run on the
       three-stage solver
   * - ``kd_rs_bm_stage.tap``
     - ``kd_rs_bm`` in ``kd_rs_dec``, stage 1 (three iterations)
     - not synthesized alone
     - 862
     - not run
   * - ``kd_rs_bm_stage.bypass``
     - ``kd_rs_bm`` in ``kd_rs_dec``, stage 2 (three iterations)
     - 18,917 (two iterations, four-stage solver)
     - 862
     - not finished on commit 26ea14e (two iterations, stopped in
       detailed routing); not run on the three-stage solver

``kd_rs_bm`` is laid out by its stages. The three stages are instances of ``kd_rs_bm_stage``. Stage 0 runs
two BM iterations per cycle on the codeword it holds, and stages 1 and 2 run three. Stage 1 ends an
8-parity codeword after one iteration of its second cycle (``T4_TAP``), and stage 2 is built with
``BYPASS`` set, so it passes 8-parity codewords unchanged and marks the codewords of flits that the fast
path has solved. One layout of each parameter set stands for its stage. The cells of the first and last
rows are from ``make synth UNIT=kd_rs_bm_stage`` and ``make synth UNIT=kd_rs_bm_stage.bypass`` on commit
7848aa7, with the four stages of two iterations of that commit, not from the whole-design run. The initial
state and the selection of the result stay in ``kd_rs_bm``, so they are timed only in synthesis, like the
glue of the other split units.

``kd_flit_packer`` is now only the glue of four sub-modules, each of them a unit of the plan above. Its own
logic used to hold 29,182 cells around ``kd_pack_plan`` and ``kd_credit_report``, which left it no way to be
laid out apart. It now sits in ``kd_pack_slot`` (slot decision, mode switch, the beat and plan select of
each cycle and the take amounts) and ``kd_pack_assembly`` (LL capture, word sources, rotations, header, beat
assembly and the output register). The cut lies at the assembly stage registers, so the glue carries the
slot's flit record and selected plan beat into registers of ``kd_pack_assembly``, and the held window flag
back into the slot decision from a register. The selected plan beat is a select in ``kd_pack_slot`` of the
plan outputs of ``kd_pack_plan``, so the path from the plan registers to the word source registers crosses
the glue twice. In the layouts of the sub-modules it is timed only against the port delays of
``constraint.sdc``. ``make synth UNIT=kd_pack_slot`` gives +291.1 ps on this kind of path (``i_held`` to
``o_plan``), and the whole path is timed in ``make synth UNIT=kd_flit_packer``. The new hierarchy was
proved equivalent to the module before the split with eqy, with ``kd_pack_plan`` and ``kd_credit_report``
black-boxed on both sides. That check is not kept in the repository.

``make synth UNIT=kd_flit_packer`` on commit 446e3a5 gives 91,156 cells and 11,005.5 um2, with a worst setup
slack of +310.2 ps (in ``kd_pack_plan``) and +414.2 ps at the registers of ``kd_pack_assembly``. On commit
ef3311b, before the split, it gave 88,437 cells, 10,772.5 um2 and +223.2 ps (``i_ll_valid`` to ``o_take_en``,
+324.1 ps after the split). The logic of the packer itself grew from 29,031 to 30,721 cells, 514 of them in
the glue (the buffers of ``o_st_data`` and ``o_st_idx``). We expect that synthesis cannot share logic across
the two new boundaries, but we have not traced the added cells. The planner, whose RTL did not change, grew
by 1,029 cells.

The class buffers differ only in depth, so one buffer of each depth stands for all eight: ``kd_rx_msgbuf``
with its defaults (128 lines, as for ``CL_WREQ``) and ``kd_rx_msgbuf.rreq`` (32 lines, as for ``CL_RREQ``). Synthesis of the second maps its lines to 12
``fakeregfile_32x46``. The eight ``kd_tx_msgq`` and the two ``kd_rs_fast`` are instantiated with their
defaults.

Results
~~~~~~~

Slack after detailed route and OpenRCX extraction, propagated clock, from ``make pnr UNIT=<module>`` on
the commit in the last column. Commits bd84475, 7002b90, f684096 and 26ce012 have the RTL of 170c83e and
add settings to ``config.mk``, in that order: those of ``kd_axi_mgr`` and ``kd_flit_packer``, the macro
halo and utilization, the hold margin of ``kd_deskew`` and the hold buffer limit. The cell count after
repair includes tap and end cap cells and hold buffers. The detailed router needed four to seven
iterations on the runs that reached it. On ``kd_train`` it took 54 minutes and 4.4 GB, on a machine shared
with other jobs.

.. list-table::
   :header-rows: 1

   * - module
     - standard cells
     - area (um2), utilization
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - router DRC
     - result
     - commit
   * - ``kd_credit_report``
     - 1,176 after synthesis, 1,328 after repair (148 end caps, no hold buffer)
     - 173, 43%
     - +540.8 / +668.6
     - +35.3 / +22.1
     - 0
     - pass
     - 1d72e96
   * - ``kd_lane_err``
     - 6,045 after synthesis, 6,706 after repair (254 hold buffers, 396 tap and end caps)
     - 782, 43%
     - +990.0 / +1,230.4
     - +43.2 / +17.8
     - 0
     - pass
     - 1d72e96
   * - ``kd_regs``
     - 6,350 after synthesis, 6,877 after repair (84 hold buffers, 443 tap and end caps)
     - 971, 42%
     - +673.2 / +730.1
     - +33.1 / +17.1
     - 0
     - pass
     - 170c83e
   * - ``kd_rx_order``
     - 10,811 after synthesis, 11,683 after repair (24 hold buffers, 671 tap and end caps)
     - 1,548, 43%
     - +118.7 / +464.8
     - +44.3 / +20.0
     - 0
     - pass
     - edb9ddf
   * - ``kd_lane_rx``
     - 21,938 after synthesis, 22,772 after repair (270 hold buffers, 1,018 tap and end caps)
     - 2,522, 41%
     - +382.2 / +738.1
     - +42.4 / +17.5
     - 0
     - pass
     - 47a7756
   * - ``kd_crc_rx``
     - 10,902 after synthesis, 11,836 after repair (18 hold buffers, 704 tap and end caps)
     - 1,632, 41%
     - +403.7 / +923.6
     - +26.3 / +13.8
     - 0
     - pass
     - 170c83e
   * - ``kd_deskew``
     - 14,356 after synthesis, 17,708 after global routing (1,321 hold buffers)
     - 2,860, 45%
     - +651.3 / +1,211.7
     - +13.9 / +6.9
     - 0
     - pass (second attempt, hold repair aims at 10 ps)
     - f684096
   * - ``kd_rs_syndrome``
     - 17,906 after synthesis (2 hold buffers)
     - 2,930, 41%
     - +728.7 / +1,082.5
     - +41.5 / +17.6
     - 0
     - pass
     - 170c83e
   * - ``kd_ll_port``
     - 6,739 after synthesis, 10,615 after repair (4 hold buffers)
     - 1,297, 26%
     - +303.1 / +560.5
     - +11.1 / +4.6
     - 0
     - pass at ``CORE_UTILIZATION`` 20 (final copy start
       cycles and the tap flag of the lane layer; passed
       before on 376249f and f42071e)
     - 50b39d8
   * - ``kd_train``
     - 11,470 after synthesis, 12,165 after repair (218 hold buffers, 689 tap and end caps)
     - 1,618, 42%
     - +377.7 / +627.2
     - +29.7 / +15.9
     - 0
     - pass
     - 1d72e96
   * - ``kd_retry``
     - 4,580 after synthesis (16 macros), 7,856 placed
     - 5,213, 41%
     - not reached
     - -91.9 after 1,587 hold buffers (clock tree
       synthesis, estimated)
     - not reached
     - fail: hold repair in clock tree synthesis
       stopped at its buffer limit
     - 1d72e96
   * - ``kd_rs_flitbuf``
     - 12,084 after synthesis (14 macros)
     - 4,126, 41% placed
     - not reached
     - not reached
     - not reached
     - fail: detailed placement in clock tree
       synthesis could not place two clock buffers
     - 170c83e
   * - ``kd_rs_flitbuf``
     - 12,084 after synthesis (14 macros)
     - 4,222, 31% placed
     - not reached
     - -53.3 before repair, -18.0 after 3,540 hold
       buffers (clock tree synthesis, estimated)
     - not reached
     - fail: hold repair in clock tree synthesis
       stopped at its buffer limit (second attempt)
     - f684096
   * - ``kd_deskew``
     - 14,356 after synthesis
     - 2,634, 41% placed
     - not reached
     - -30.0 before repair, +5.2 after 3,281 hold
       buffers (clock tree synthesis, estimated)
     - not reached
     - fail: hold repair in clock tree synthesis
       stopped at its buffer limit
     - 170c83e
   * - ``kd_retry``
     - 8,550 after synthesis (16 macros)
     - 5,839, 41% placed
     - not reached
     - -66.0 before repair, -45.4 after 2,382 hold
       buffers (clock tree synthesis, estimated)
     - not reached
     - fail: hold repair in clock tree synthesis
       stopped at its buffer limit
     - registered stores, not kept
   * - ``kd_retry``
     - 5,101 after synthesis (16 macros, 56 hold buffers)
     - 5,441, 42%
     - +347.1 / +345.2
     - +41.5 / -0.8
     - 0
     - fail: hold at the fast corner after extraction
     - 9bbe7ca
   * - ``kd_retry``
     - 5,101 after synthesis (16 macros, 568 hold buffers)
     - 5,478, 42%
     - +347.1 / +345.2
     - +57.9 / +7.8
     - 0
     - pass (fourth attempt, hold repair aims at 40 ps)
     - c7d15cd
   * - ``kd_stream``
     - 16,180 after synthesis, 21,559 after repair (1,170 hold buffers)
     - 2,449, 24%
     - +339.5 / +567.4
     - +30.3 / +15.9
     - 0
     - pass at ``CORE_UTILIZATION`` 20 with pins on two
       layer pairs (second attempt)
     - cf8b963
   * - ``kd_tx_fec``
     - 39,828 after synthesis, 41,224 after repair
     - 6,116, 41%
     - +12.0 after global routing (slow corner,
       estimated)
     - not reached
     - not reached
     - miss after two attempts: detailed routing did
       not finish with the default settings, nor at
       30% with padding (+14.0 after global routing,
       2,887 violations at 80% of the first
       iteration)
     - cf8b963
   * - ``kd_rs_flitbuf``
     - 12,880 after synthesis (14 macros), 18,718 after repair (83 hold buffers)
     - 4,587, 32%
     - +267.0 / +306.6
     - +25.9 / +8.2
     - 0
     - pass (third attempt, falling-edge write port)
     - ef3311b
   * - ``kd_rs_chien``
     - 28,006 after synthesis, 28,890 after repair (241 hold buffers)
     - 3,772, 41%
     - +539.9 / +991.0
     - +45.6 / +15.2
     - 0
     - pass
     - ef3311b
   * - ``kd_pack_slot``
     - 3,372 after synthesis, 5,008 after repair (24 hold buffers)
     - 452, 26%
     - +234.6 / +515.0
     - +44.2 / +15.1
     - 0
     - pass at ``CORE_UTILIZATION`` 20 with pins on two
       layer pairs (LL input held off while ``tx_en`` is
       low; passed before on 4b4f047)
     - 024ee13
   * - ``kd_rs_enc``
     - 13,540 after synthesis
     - 2,059, 41% placed
     - -39.8 after global routing (slow corner,
       estimated), at ``o_parity``
     - not reached
     - not reached
     - miss: stopped in detailed routing (680
       violations), port delays of 30%
     - a7fcf08
   * - ``kd_rs_enc``
     - 13,540 after synthesis, 14,504 after repair (1 hold buffer)
     - 2,059, 41%
     - +149.3 / +399.8
     - +47.7 / +23.5
     - 0
     - pass with the port budgets of ``kd_tx_fec``
       (second attempt)
     - 1aaa0b4
   * - ``kd_ll_join``
     - 45,504 after synthesis (20,274 in its final copy FIFO), 846 hold buffers
     - 6,165, 42% placed
     - -307.1 after clock tree synthesis (slow
       corner, estimated), ``i_crc_calc[15]`` to
       ``o_vd2_reason[0]``
     - not reached
     - not reached
     - miss: stopped in global routing (second
       attempt, port delays of 30%)
     - ef3311b
   * - ``kd_crc_fix``
     - 26,064 after synthesis
     - placed, +21.0 after global routing
       (estimated)
     - not reached
     - not reached
     - 2,335 in the second iteration
     - not finished: stopped in detailed routing
     - ef3311b
   * - ``kd_tx_msgq``
     - 16,880 after synthesis (16 macros), 21,661 after repair (235 hold buffers)
     - 3,818, 32%
     - +101.8 / +226.2
     - +37.2 / +17.7
     - 0
     - pass
     - 1b18226
   * - ``kd_rs_bm_stage``
     - 18,391 after synthesis, 19,600 after repair (71 hold buffers)
     - 2,283, 42%
     - +328.7 / +887.4
     - +70.0 / +17.9
     - 0
     - pass
     - 26ea14e
   * - ``kd_pack_assembly``
     - 26,888 after synthesis, 34,976 after global routing (1,446 hold buffers)
     - 3,995, 23%
     - +469.2 after global routing (estimated)
     - not reached
     - 14,537 after the first iteration, 11,183 at
       40% of the second
     - not finished: stopped in detailed routing
     - 4b4f047
   * - ``kd_rs_bm_stage.bypass``
     - 18,917 after synthesis (17 hold buffers)
     - 2,317, 41%
     - not reached
     - not reached
     - 5,965 after the first iteration
     - not finished: stopped in detailed routing
     - 26ea14e

``kd_retry`` writes ``i_st_data`` straight into the write data pins of its 16 ``fakeregfile_128x64``. The
macro library gives a hold time of 50 ps, and the port has a minimum delay of 20 ps, so after clock tree
synthesis 1,159 endpoints, led by the write data pins, missed hold by up to 121.2 ps. Hold repair inserted 1,587 buffers, brought
the worst to -91.9 ps and stopped at the repair's limit of buffers (``RSZ-0060``), so the layout ended in
clock tree synthesis. No setting of ``config.mk`` removes this without weakening the port constraint. The
same write data comes from a register of the packer in the whole design, where it will need the same hold
delay on 1,024 bits.

A second layout ran on a version of ``kd_retry`` whose register files took their write enable, address and
data from flops one cycle after the store port. It failed in the same step. After
clock tree synthesis 1,972 endpoints missed hold, the worst by 66.0 ps at the write data of a register file
(``wdata_in``). Repair inserted 2,382 buffers and stopped at its limit (``RSZ-0060``), and the worst
endpoint stayed at -45.4 ps from its 200th iteration on. The register files have a hold time of 50 ps in
both corners, because their library has one corner. A flop that drives their write data directly misses
hold, and the 1,024 write data pins of the 16 register files need more buffers than the repair limit of
the unit allows. ``kd_rs_flitbuf``, ``kd_tx_msgq`` and ``kd_rx_msgbuf`` write 512 or 520 bits into register
files from a port or a flop through little logic and can meet the same limit.
That version was not kept. The wrappers now launch the write port from falling-edge registers
(Constraints), which keeps the store at one cycle and gives the write pins of the register files
half a period of hold margin. Both layouts of ``kd_retry`` above are from the RTL before that change.

The third layout, on commit 9bbe7ca with the falling-edge write port, passed clock tree synthesis with 43
endpoints under the hold margin and 56 hold buffers in all, routed with no DRC violation and met setup at
both corners. It failed the sign-off check by 0.8 ps of hold at the fast corner, from the port
``i_rp_rd_seq[4]`` to a read address pin of a register file, which has the same 50 ps hold time as the
write pins. Repair aimed at 20 ps on estimated parasitics, so the fourth attempt, on commit c7d15cd, lets it aim at
40 ps for this unit (``config.mk``). It inserted 568 hold buffers and passed, with +7.8 ps of hold at the
fast corner after extraction.

``kd_ll_port`` has 2,241 pins on 1,151 um2 of cells, and at 40% utilization its pins do not fit the die
edge. At 20% the detailed router started with 1,947 violations after its first iteration and 227 after the
second, and reached zero. Clock tree synthesis and its hold repair added 1,793 hold buffers.

``kd_stream`` has 5,343 pins on 2,065 um2 of cells. With pins on M4 and M5 alone it needed a core at 2%.
Pin placement and global routing passed there, but the detailed router held 16.1 GB five minutes into its
first iteration and was stopped, so no figure exists. The second attempt puts the pins on M4 and M6 and on
M5 and M7 at 20% utilization. Its pin placement alone was checked: 7,432 slots for the 5,343 pins on a core
of 10,312 um2. The run was started on commit cf8b963, which has the RTL of 1d72e96. After global routing
it had 21,560 cells (1,170 hold buffers) on 2,449 um2 (24%) and, on estimated parasitics, +97.3 ps of setup
and +20.3 ps of hold slack. The first detailed routing of this attempt was stopped at 40% of its first
iteration with 712 violations at 7.0 GB, when the process that ran it ended. It was resumed from the global
route of the same run, and detailed routing then finished in 27 minutes with a peak of 9.0 GB and no
violation left. The sign-off check found every net routed and the slack in the table above.

One ``kd_tx_fec`` run met timing through global routing, with +12.0 ps of setup slack on estimated
parasitics at the slow corner (repair found 25 setup violations, the worst -1.4 ps at ``o_beat[409]``, and
could not reach its 20 ps margin) and no hold violation. Its detailed routing had 2,610 violations at 30%
of the first iteration and grew to 9.7 GB of memory within 13 minutes. The kernel then ended it for lack of
memory (peak 10.4 GB) while other jobs shared the machine, 27 minutes into the step. An earlier run was
stopped in the same step after 34 minutes. A further run on 3 threads reached detailed routing 20 minutes
after its start and ran it for 77 minutes: 9,911 violations after the first iteration, 2,429 after the
second, and 2,276 at 30% of the third, with up to 14.5 GB of memory. It was stopped there, unfinished. No
router DRC, extracted slack or fast-corner figure exists from these runs, which all used the default
settings. The second attempt uses 30% utilization, a placement density of 0.48 and one site of padding on
each side of every cell, so that the XOR trees of the encoders and the CRC leave the router room for pin
access. It was started on commit cf8b963. After clock tree synthesis it had 44,456 cells (139 hold
buffers) at 31% and, on estimated parasitics, +20.0 ps of setup and +20.1 ps of hold slack. After global
routing it had +14.0 ps of setup and +20.2 ps of hold slack. Its detailed routing was resumed from that
global route after the first run of the step ended with the process that started it, and at 80% of the
first iteration it had 2,887 violations (5,804 at 50%) and held 16.5 GB. It was stopped there to keep
memory for the test runs. After two attempts the layout of ``kd_tx_fec`` is a miss with +14.0 ps after
global routing as its best figure. Its encoder and its CRC are laid out as sub-modules instead (below).

``kd_rs_flitbuf`` holds eight ``fakeregfile_64x64`` for the beats and six ``fakeregfile_32x46`` for the
error lists. The macro placer put the eight beat macros in one row along the top of the core, 4 um apart
and 2 um from the edge, which is the halo of 2 um on each side. The tap cell step removes the rows within
2 um of a macro, so no row was left in those gaps or above the macros. Clock tree synthesis placed two leaf
buffers of the register file clocks in two of the gaps, and detailed placement found no site within its
reach of 100 rows, because the nearest rows lay 27.7 um below. The layout ended there. The second attempt
keeps 4 um around every macro, which leaves 4 um of rows in each gap, and lowers the utilization to 30%
to make room for the wider halos. ``kd_tx_msgq`` (16 ``fakeregfile_32x46``) and ``kd_rx_msgbuf`` (9 or 12
register files) have the same settings from their first run.

The second attempt at ``kd_rs_flitbuf`` passed clock tree synthesis with its clock buffers placed and
failed in its hold repair. ``kd_rs_flitbuf`` writes ``i_wr_beat`` straight into the write data of its beat
macros, as ``kd_retry`` does. 1,117 endpoints, all at the write data of the register
files, started at up to -53.3 ps. Repair inserted 3,540 buffers, its limit of 20% of the instances, and
stopped at -18.0 ps (``RSZ-0060``). The worst slack rose steadily over the repair, so the third attempt
allows 60% of the instances as hold buffers. The limit is an option of the repair command that the flow
does not expose, so ``syn/hold_buffers.tcl`` wraps the repair step of the flow in clock tree synthesis and
in global routing to add it. ``kd_tx_msgq`` and ``kd_rx_msgbuf`` get the same limit from their first run.
The third attempt, on commit ef3311b, launched the write port of both macro groups from falling-edge
registers. Clock tree synthesis found 65 endpoints under the hold margin and inserted 83 buffers, and the
layout passed with no DRC violation after 47 minutes of detailed routing at up to 8.2 GB. The whole-design
synthesis then showed that the error list RAM cannot keep the falling edge, because its write port comes
from the fast path through the status logic (Constraints), so it launches on the rising edge again since
commit 5267e2e, as does every write enable. That RTL has not been laid out. ``make synth
UNIT=kd_rs_flitbuf`` on it gives +349.0 ps of setup and -50.0 ps of hold before placement, at the write
data pins of the error list RAM, which hold repair has to delay by about 50 ps on each of its bits.

``kd_deskew`` registers the 576 lane bits at its ports (``in_r``) and shifts them through its skew stages
(``delay_r``) with no logic in between. After clock tree synthesis 2,687 endpoints missed hold, the worst
by 30.0 ps on estimated parasitics. Repair brought every one of them to at least +5.2 ps with 1,165
buffers, then kept adding buffers on the way to its margin of 20 ps until it reached its limit of 3,281
(``RSZ-0060``), which ends the flow. The second attempt lets repair aim at 10 ps for this unit. The
sign-off check on extracted parasitics is the same, so a hold slack under zero there still fails it.
The second attempt, on commit f684096, reached +10.0 ps with 1,309 hold buffers in clock tree synthesis.
After global routing it had 17,708 cells (1,321 hold buffers) on 2,860 um2 (45%), +402.6 ps of setup slack
and no hold violation, both estimated. Its detailed routing has not finished.

``kd_ll_join`` forms its second verdict (``o_vd2_reason`` and the other ``o_vd2`` outputs) in logic from
its CRC and fix inputs: the slot entry read a cycle ahead gives the stored CRC difference, the difference
is compared with the fix term, and the result picks the reason. Under the unit constraints both ends of
such a path take 624.9 ps, which leaves 783.2 ps for the logic after the clock uncertainty. On commit
170c83e, when ``i_fix_slot`` still selected the slot tables in the cycle of the verdict, the path took
about 1,400 ps (``i_fix_slot[1]`` to ``o_vd2_reason[0]``, 27 cells after placement), and the layout had
-632.7 ps of setup slack after placement and -565.0 ps after repair in clock tree synthesis, both
estimated. Its detailed routing was ended by the kernel for lack of memory (1,958 violations at 40% of its
first iteration, 6.7 GB), while two CI runs and three other layouts shared the machine. The second
attempt, on commit ef3311b with the slot tables read a cycle ahead, still had -307.1 ps after clock tree
synthesis, from ``i_crc_calc[15]`` to ``o_vd2_reason[0]`` (about 1,090 ps of logic), and was stopped in
global routing. In the whole design that path starts at registers, and ``i_crc_calc`` arrives 105.6 ps
after the clock, so commit 8d2d204 gives the joiner the port delays of its place in the design
(Constraints). OpenSTA on the joiner's netlist from the synthesis step of the second attempt gives
+190.3 ps under those delays, before placement, with the worst path from ``window_r`` to
``o_vd2_reason[0]``. A third layout with them has not
run, because a run of the joiner takes about two hours on this machine.

``kd_rs_enc`` is laid out once for the two encoders of ``kd_tx_fec``, and ``kd_crc32_beat`` is the CRC of
both ``kd_tx_fec`` and ``kd_crc_rx``, whose layout passed. The glue of ``kd_tx_fec`` (2,249 cells: the
insertion select and the output register) is timed in synthesis only. The first run of ``kd_rs_enc``, with
30% of the period on every port, had -39.8 ps after global routing from ``i_crc_symbols`` to
``o_parity``, a path that has no register in ``kd_tx_fec`` either. With the budgets that ``make budget``
reads from ``kd_tx_fec`` it passed.

``kd_crc_fix`` routed slowly: its detailed router had 2,564 violations after the first iteration and 2,335
at 80% of the second, and it was stopped there to free memory for the whole-netlist test.

