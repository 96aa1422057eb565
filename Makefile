# Albaldah-TSN build and check targets
SHELL := /bin/bash
export TMPDIR := /tmp

TOP       := abt_top
TOP_F     := rtl/abt_top.f
SIM_F     := rtl/abt_top_sim.f
BUILD     := build

# Lists of make test, also read by make coverage
TEST_LISTS := $(sort $(wildcard dv/unit/*/tests.list dv/integ/tests.list dv/top/tests.list))

# Simulations at once, for example JOBS=2 on a shared machine (default: CPU
# count), and the wall-clock limit of one test in seconds
JOBS ?=
TIMEOUT ?=
RUN_FLAGS := $(if $(JOBS),--jobs $(JOBS)) $(if $(TIMEOUT),--timeout $(TIMEOUT))

.PHONY: all ci lint test test-long test-long-hop elab coverage formal formal-long model synth pnr gates mutants clean

all: ci

# What CI runs
ci: lint elab test coverage formal mutants

# Sizes of the layout build, as set by LAYOUT_SIZES=1 in syn/config.mk
LAYOUT_PARAMS := -GNumCells=512 -GNumSlots=2048 -GNumStreams=16

lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall -f rtl/abt_top_lint.f --top-module $(TOP)
	verilator --lint-only -Wall -f rtl/abt_top_lint.f --top-module $(TOP) $(LAYOUT_PARAMS)
	slang --quiet -f rtl/abt_top_lint.f --top $(TOP)

# The tests run on coverage builds, so make coverage reads their data and
# reruns only tests whose data is missing or older than their sources.
test:
	python3 dv/run_tests.py --coverage $(RUN_FLAGS) --list $(TEST_LISTS)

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

coverage:
	python3 dv/coverage_report.py $(RUN_FLAGS) --list $(TEST_LISTS)

formal:
	bash dv/formal/run.sh

# Proof tasks too slow for CI
formal-long:
	bash dv/formal/run.sh long

model:
	bash dv/model/run.sh

synth:
	bash syn/run_synth.sh

# Layout unit by unit at reduced sizes and the gate-level run, outside CI.
# abt_egate is too large for one run and is laid out as its four submodules.
# make pnr also fails if these designs leave out a module of rtl/abt_top.f.
PNR_UNITS ?= abt_tbase abt_stamp abt_parse abt_csr abt_seq abt_hold abt_bufm \
	abt_egate_gcl abt_egate_queue abt_egate_select abt_egate_tx

pnr:
	@status=0; bash syn/run_pnr.sh --cover $(PNR_UNITS) || status=1; \
	for unit in $(PNR_UNITS); do bash syn/run_pnr.sh $$unit || status=1; done; exit $$status

# NETLIST=<file> checks a netlist made elsewhere instead of synthesizing one
gates:
	bash dv/gate/run.sh

# With JOBS=N, N mutants at once, each running its tests one at a time
mutants:
	python3 dv/mutants/run_mutants.py $(if $(JOBS),--jobs $(JOBS) --test-jobs 1)

clean:
	rm -rf $(BUILD)
