# Albaldah-TSN build and check targets
SHELL := /bin/bash
export TMPDIR := /tmp

TOP       := abt_top
TOP_F     := rtl/abt_top.f
SIM_F     := rtl/abt_top_sim.f
BUILD     := build

.PHONY: all ci lint test test-long test-long-hop elab formal formal-long model synth pnr gates mutants clean

all: ci

# What CI runs
ci: lint test elab formal

lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall -f rtl/abt_top_lint.f --top-module $(TOP)
	slang --quiet -f rtl/abt_top_lint.f --top $(TOP)

test:
	python3 dv/run_tests.py --list $(sort $(wildcard dv/unit/*/tests.list dv/integ/tests.list dv/top/tests.list))

# Full-length runs of the use cases, outside CI
test-long: test-long-hop
	python3 dv/run_tests.py --list dv/top/long/tests.list --timeout 14400

# Use case 1 at full size: 8 shards of fixed seeds, SHARD_JOBS at once, counts summed
SHARD_JOBS ?= 4
test-long-hop:
	python3 dv/run_shards.py --shards 8 --jobs $(SHARD_JOBS) --frames 112000 --min-idle 100000 -- \
	  +sched_mbps=4000 +len_max=512 +max_cycles=20000000

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

formal:
	bash dv/formal/run.sh

# Proof tasks too slow for CI
formal-long:
	bash dv/formal/run.sh long

model:
	bash dv/model/run.sh

synth:
	bash syn/run_synth.sh

# Layout at reduced sizes and the gate-level run, outside CI
pnr:
	bash syn/run_pnr.sh

gates:
	bash dv/gate/run.sh

mutants:
	python3 dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)
