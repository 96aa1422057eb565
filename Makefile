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

.PHONY: all ci lint test test-long elab coverage formal model synth mutants clean

all: ci

# What CI runs
ci: lint elab test coverage formal mutants

lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall -f rtl/abt_top_lint.f --top-module $(TOP)
	slang --quiet -f rtl/abt_top_lint.f --top $(TOP)

# The tests run on coverage builds, so make coverage reads their data and
# reruns only tests whose data is missing or older than their sources.
test:
	python3 dv/run_tests.py --coverage $(RUN_FLAGS) --list $(TEST_LISTS)

# Full-length runs of the use cases, outside CI
test-long:
	python3 dv/run_tests.py --list dv/top/long/tests.list --timeout 14400

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

coverage:
	python3 dv/coverage_report.py $(RUN_FLAGS) --list $(TEST_LISTS)

formal:
	bash dv/formal/run.sh

model:
	bash dv/model/run.sh

synth:
	bash syn/run_synth.sh

mutants:
	python3 dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)
