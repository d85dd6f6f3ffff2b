# vidalia-rdma make targets
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
TOP ?= vdl_top
RTL_FILES := rtl/vdl.f
VERILATOR ?= verilator
SLANG ?= slang

.PHONY: all ci lint test elab model mutants coverage formal clean

all: lint test

# Every CI stage as .ci/run runs it, without the package install
ci:
	BUILD=$(BUILD) bash .ci/run --no-install

# Lint the shipped build with both open front ends
lint:
	$(VERILATOR) --lint-only -Wall +1364-2005ext+v -Irtl/include -f $(RTL_FILES) --top-module $(TOP)
	$(SLANG) -q -Irtl/include -f $(RTL_FILES) --top $(TOP) -Werror=default

# Unit and top-level tests, with COVERAGE=1 also writing coverage data
test:
	BUILD=$(BUILD) bash dv/run_all.sh

# Line, branch and cover point coverage of the unit and top-level tests. With
# COVERAGE_REUSE=1 it only reports the data of the last COVERAGE=1 make test.
coverage:
	BUILD=$(BUILD) bash dv/coverage.sh

# Formal proofs and the simulator runs of their concurrent forms
formal:
	BUILD=$(BUILD) bash formal/run.sh

# Protocol models, outside CI
model:
	BUILD=$(BUILD) bash model/run.sh

# Planted faults, each on a copy of the design
mutants:
	BUILD=$(BUILD) python3 dv/mutants/run.py

clean:
	rm -rf $(BUILD)

include tools/tools.mk
include tools/synth.mk
include tools/formal_sim.mk
include tools/equiv.mk
include tools/gls.mk

# Release checks, outside CI like layout
.PHONY: equiv gls

# Every synthesized block and every routed block against the RTL
equiv: $(EQUIV_RESULTS)
	@cat $^ > $(EQUIV_BUILD)/summary.txt
	@cat $(EQUIV_BUILD)/summary.txt
	@awk '$$2 == "proved" { proved++ } $$2 != "proved" { failed++ } \
	  END { printf "%d proved, %d failed\n", proved, failed; exit failed > 0 }' $(EQUIV_BUILD)/summary.txt

# The synthesized vdl_top from X through reset, then each test of GLS_TESTS with it as side a.
# A step with no line in results.txt did not run, and counts as failed.
gls:
	@mkdir -p $(GLS_BUILD)
	@rm -f $(GLS_BUILD)/results.txt
	@-$(MAKE) --no-print-directory gls-reset
	@-$(MAKE) --no-print-directory gls-test
	@grep '^build ' $(GLS_BUILD)/results.txt 2>/dev/null || echo "build not run (testbench up to date, or not reached)"
	@for step in reset $(GLS_TESTS); do \
	  awk -v step=$$step '$$1 == step' $(GLS_BUILD)/results.txt 2>/dev/null | tail -n 1 | grep . || echo "$$step not run"; \
	done > $(GLS_BUILD)/summary.txt
	@cat $(GLS_BUILD)/summary.txt
	@awk '$$2 == "passed" { passed++ } $$2 != "passed" { failed++ } \
	  END { printf "%d passed, %d failed\n", passed, failed; exit failed > 0 }' $(GLS_BUILD)/summary.txt
