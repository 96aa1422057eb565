# Albaldah-TSN build and check targets
SHELL := /bin/bash
export TMPDIR := /tmp

TOP       := abt_top
TOP_F     := rtl/abt_top.f
SIM_F     := rtl/abt_top_sim.f
BUILD     := build

.PHONY: all ci lint test test-long elab formal model synth pnr gates mutants clean

all: ci

# What CI runs
ci: lint test elab

lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall -f rtl/abt_top_lint.f --top-module $(TOP)
	slang --quiet -f rtl/abt_top_lint.f --top $(TOP)

test:
	python3 dv/run_tests.py --list $(sort $(wildcard dv/unit/*/tests.list dv/integ/tests.list dv/top/tests.list))

# Full-length runs of the use cases, outside CI
test-long:
	python3 dv/run_tests.py --list dv/top/long/tests.list --timeout 14400

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

formal:
	bash dv/formal/run.sh

model:
	bash dv/model/run.sh

synth:
	bash syn/run_synth.sh

# Layout unit by unit at reduced sizes and the gate-level run, outside CI
PNR_UNITS ?= abt_tbase abt_stamp abt_parse abt_csr abt_seq abt_hold abt_bufm abt_egate

pnr:
	@status=0; for unit in $(PNR_UNITS); do bash syn/run_pnr.sh $$unit || status=1; done; exit $$status

gates:
	bash dv/gate/run.sh

mutants:
	python3 dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)
