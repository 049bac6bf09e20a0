# One config for every synthesis and layout run; DESIGN_NAME selects the whole design or one unit
export PLATFORM          = asap7
export DESIGN_NAME      ?= kd_adapter
export DESIGN_NICKNAME  ?= $(DESIGN_NAME)
export KD_ROOT          ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export KD_FILELIST      ?= rtl/kd_adapter.f
export VERILOG_FILES     = $(foreach f,$(shell grep -v "^\s*\#" $(KD_ROOT)/$(KD_FILELIST)),$(KD_ROOT)/$(f))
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
export TNS_END_PERCENT   = 100
