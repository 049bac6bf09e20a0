# One config for every synthesis and layout run; DESIGN_NAME selects the whole design or one unit
export PLATFORM          = asap7
export DESIGN_NAME      ?= kd_adapter
export DESIGN_NICKNAME  ?= $(DESIGN_NAME)
export KD_ROOT          ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Nested -f lists are expanded here; paths are relative to the repository root
export KD_FILELIST      ?= rtl/kd_adapter.f
kd_files = $(if $(1),$(foreach w,$(shell sed 's:\#.*::;s://.*::' $(KD_ROOT)/$(1)),$(if $(filter %.f,$(w)),$(call kd_files,$(w)),$(filter-out -f,$(w)))))
export VERILOG_FILES     = $(foreach f,$(call kd_files,$(KD_FILELIST)),$(KD_ROOT)/$(f))
export VERILOG_DEFINES   = -D KD_ASAP7_MACROS
export SDC_FILE          = $(KD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE     :=

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

KD_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS   = $(foreach m,$(KD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS   = $(foreach m,$(KD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.55

# PIN-BOUND UNITS
# The IO placer puts one pin per two tracks on the die edge, 96 nm on M4 or M5. kd_ll_port has 2,241 pins on
# 1,151 um2 of cells, and at 20% its edge is 1.4 times what its pins need.
ifneq ($(filter $(DESIGN_NAME),kd_ll_port),)
export CORE_UTILIZATION   = 20
endif

# kd_axi_mgr has 2,873 pins on about 3,500 um2 of cells (its share of the bridge in synthesis). At 40% its
# edge holds about 1.35 times its pins, which leaves no room for an error in that estimate. At 30% it holds
# about 1.55 times.
ifneq ($(filter $(DESIGN_NAME),kd_axi_mgr),)
export CORE_UTILIZATION   = 30
endif

# kd_stream has 5,343 pins (four 520-bit lines each way) on 2,065 um2 of cells. On M4 and M5 alone its pins
# needed a core at 2%, and the detailed router grew past 16 GB on that area. M6 and M7 add a pin every 128 nm,
# so 293 um of edge holds the pins, and at 20% the core edge is 1.4 times that.
ifneq ($(filter $(DESIGN_NAME),kd_stream),)
export CORE_UTILIZATION   = 20
export IO_PLACER_H        = M4 M6
export IO_PLACER_V        = M5 M7
endif

# The whole kd_flit_packer has 6,737 pins (the windows of eight class queues) on about 10,200 um2. On M4 and M5
# its edge at 40% holds 0.97 times its pins. With M6 and M7 it holds about 1.7 times, at the default
# utilization, so the core stays small for a unit of this size.
ifneq ($(filter $(DESIGN_NAME),kd_flit_packer),)
export IO_PLACER_H        = M4 M6
export IO_PLACER_V        = M5 M7
endif

# The own logic of the packer is split in two. kd_pack_assembly has 5,835 pins (the class windows, the stored
# beat and the LL message in, the beat out) on 3,430 um2 of cells, and kd_pack_slot has 1,587 pins (two
# plans of four beats in) on 353 um2. At 40% on M4 and M5 their edges would hold 0.64 and 0.76 times their
# pins. On two layer pairs at 20% they hold about 1.6 and 1.9 times.
ifneq ($(filter $(DESIGN_NAME),kd_pack_assembly kd_pack_slot),)
export CORE_UTILIZATION   = 20
export IO_PLACER_H        = M4 M6
export IO_PLACER_V        = M5 M7
endif

# ROUTING CONGESTION
# At 40% and a density of 0.55 the detailed router still had about 2,300 violations in kd_tx_fec in its third
# iteration, at up to 14.5 GB, and 2,335 in kd_crc_fix (eight look-ups of its correction table into an XOR
# tree) in its second. A larger core, a lower density and one site of padding beside every cell leave room
# for pin access in the XOR trees of the encoders and the CRC.
ifneq ($(filter $(DESIGN_NAME),kd_tx_fec kd_crc_fix),)
export CORE_UTILIZATION   = 30
export PLACE_DENSITY      = 0.48
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# MACRO UNITS
# The macro placer keeps MACRO_PLACE_HALO between macros and from the core edge, and the tap cell step
# removes the rows within 2 um of a macro. At 2 um no row was left in the gaps, and clock tree synthesis of
# kd_rs_flitbuf put two leaf buffers of the register file clocks into such a gap, out of the reach of
# detailed placement. At 4 um each gap keeps 4 um of rows. The macros with these halos and the cells at a
# density of 0.55 would then fill 83% to 104% of a core at 40%, and 62% to 78% at 30%.
ifneq ($(filter $(DESIGN_NAME),kd_rs_flitbuf kd_tx_msgq kd_rx_msgbuf),)
export MACRO_PLACE_HALO   = 4 4
export CORE_UTILIZATION   = 30
endif

# The register files have a hold time of 50 ps in both corners, and their write data comes from a port or a
# flop through little logic. In kd_rs_flitbuf 1,117 endpoints started at up to -53.3 ps, and repair in
# clock tree synthesis stopped at its default limit of 20% of the instances (3,540 buffers) at -18.0 ps.
# These units allow 60%, in clock tree synthesis and in global routing.
ifneq ($(filter $(DESIGN_NAME),kd_rs_flitbuf kd_tx_msgq kd_rx_msgbuf),)
export KD_MAX_BUFFER_PERCENT = 60
export PRE_CTS_TCL           = $(KD_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(KD_ROOT)/syn/hold_buffers.tcl
endif

# PARAMETER SETS
# make synth and make pnr UNIT=<module>.<set> build the module with the parameters of one of its instances.
# The class buffers of kd_link_rx hold 128 lines (the default, as for CL_WREQ) or 32 lines (CL_RREQ and
# CL_WRESP).
ifeq ($(DESIGN_NICKNAME),kd_rx_msgbuf.rreq)
export VERILOG_TOP_PARAMS = DEPTH 32
endif

# Stage 0 of kd_rs_bm is the default set with two iterations per cycle. Stage 1 runs three and ends an 8-parity
# codeword after one iteration of its second cycle. Stage 2 runs three, passes 8-parity codewords unchanged
# and drops the slots that the fast path solved.
ifeq ($(DESIGN_NICKNAME),kd_rs_bm_stage.tap)
export VERILOG_TOP_PARAMS = ITERATIONS 3 T4_TAP 1
endif

ifeq ($(DESIGN_NICKNAME),kd_rs_bm_stage.bypass)
export VERILOG_TOP_PARAMS = ITERATIONS 3 BYPASS 1
endif

export TNS_END_PERCENT   = 100

# Repairs run on estimated parasitics and the sign-off check on extracted ones, so they keep a margin
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20

# HOLD REPAIR
# kd_deskew registers the 576 lane bits at its ports and shifts them through its skew stages with no logic
# between, so 2,687 endpoints start at up to -30 ps of hold slack. With a margin of 20 ps, repair in clock
# tree synthesis brought all of them to +5.2 ps with 1,165 buffers, then stopped at its limit of 3,281
# buffers (RSZ-0060) short of the margin. Repair aims at 10 ps here. The sign-off check is unchanged.
ifneq ($(filter $(DESIGN_NAME),kd_deskew),)
export HOLD_SLACK_MARGIN  = 10
endif

# The read address of the kd_retry register files comes from its ports into a 50 ps hold time. With a
# margin of 20 ps, repair left one such pin at -0.8 ps at the fast corner after extraction, so repair
# aims at 40 ps here.
ifneq ($(filter $(DESIGN_NAME),kd_retry),)
export HOLD_SLACK_MARGIN  = 40
endif

# Constant tables (the CRC correction term, 256 x 32, and the decoder's GF tables) are read-only and map to
# logic. Every RAM sits behind kd_ram_1r1w or kd_ram_1p, so raising the inferred-memory limit for them admits
# no RAM that should be a macro.
export SYNTH_MEMORY_MAX_BITS = 8192
