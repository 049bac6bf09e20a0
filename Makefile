# Kitale-D2D build and test entry points
TEST      ?=
SEED      ?= 1
PHY_DLY   ?= 8
UNIT      ?= kd_adapter
JOBS      ?= $(shell nproc)
TOP_LIST  := rtl/kd_adapter.f
PYTHON    ?= python3

export TMPDIR ?= /tmp

.PHONY: all lint test elab model formal synth pnr mutants clean

all: lint test elab

lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(TOP_LIST) --top-module kd_adapter
	slang --quiet -f $(TOP_LIST) --top kd_adapter

test:
	$(PYTHON) scripts/run_tests.py --seed $(SEED) --phy-dly $(PHY_DLY) --jobs $(JOBS) $(if $(TEST),--test $(TEST))

elab:
	yosys -q -l build/elab.log -s syn/elab.ys

model:
	bash model/run.sh

formal:
	bash formal/run.sh

synth:
	bash syn/run_synth.sh $(UNIT)

pnr:
	bash syn/run_pnr.sh $(UNIT)

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

clean:
	rm -rf build
