# Kitale-D2D build and test entry points
TEST      ?=
SEED      ?= 1
PHY_DLY   ?= 8
UNIT      ?= kd_adapter
FROM      ?=
INST      ?=
NETSIM_BLOCKS ?= 0
JOBS      ?= $(shell nproc)
BUILD_JOBS ?= $(JOBS)
MUTANT_JOBS ?= $(JOBS)
MUTANT_BUILD_JOBS ?= 2
FORMAL_JOBS ?= 2
FORMAL_PARALLEL ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
TOP_LIST  := rtl/kd_adapter.f
PYTHON    ?= python3

export TMPDIR ?= /tmp

.PHONY: all lint test coverage elab model formal synth budget pnr gatesim gatesim_cells netsim mutants clean

all: lint test elab

lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(TOP_LIST) --top-module kd_adapter
	slang --quiet -f $(TOP_LIST) --top kd_adapter

# Every test is built with coverage on, so make coverage reads the files of the last full run
test:
	$(PYTHON) scripts/run_tests.py --coverage --seed $(SEED) --phy-dly $(PHY_DLY) --jobs $(JOBS) \
	  --build-jobs $(BUILD_JOBS) $(if $(TEST),--test $(TEST))

coverage:
	$(PYTHON) scripts/coverage.py

elab:
	@mkdir -p build
	yosys -q -l build/elab.log -s syn/elab.ys

model:
	bash model/run.sh

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_PARALLEL=$(FORMAL_PARALLEL) bash formal/run.sh

# With FROM=<module>, the instance of UNIT in the netlist of make synth UNIT=<module> is timed alone
synth:
	bash syn/run_synth.sh $(UNIT) $(FROM)

# Needs the netlist of make synth UNIT=$(FROM); INST is the instance path of the sub-module in it
budget:
	bash syn/run_budget.sh $(FROM) $(INST)

pnr:
	bash syn/run_pnr.sh $(UNIT)

# Needs the netlist of make synth UNIT=<module>
gatesim:
	bash syn/run_gatesim.sh $(UNIT)

# Writes build/cells/gatesim_cells.v and compares every model with the PDK's Verilog model in Icarus
gatesim_cells:
	bash syn/gatesim_cells.sh

# Runs tests in Verilator with the netlist of UNIT in place of its RTL, synthesizing UNIT first if needed.
# With FROM=<module>, the instance of UNIT is taken out of the netlist of make synth UNIT=<module>.
# With NETSIM_BLOCKS=<cells>, every netlist module of at least that many cells is built as a Verilator library of its own.
netsim:
	bash syn/run_netsim.sh "$(UNIT)" "$(TEST)" "$(SEED)" "$(BUILD_JOBS)" "$(PHY_DLY)" "$(FROM)" "$(NETSIM_BLOCKS)"

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS)

clean:
	rm -rf build
