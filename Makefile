# Lydd-FA build and check targets

export LFA_ROOT := $(CURDIR)
BUILD ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := -f rtl/lfa.f
MACRO_F := -f rtl/macros.f
UNITS_WITH_TB := icred rob egrant ibuf regs link ram
# Unit testbenches of make test: a unit alone runs on both builds, unit:build on that build only.
# The small-build rob and ibuf testbenches run in make test-long, outside CI, to save their builds.
UNIT_RUNS := icred egrant regs link ram rob:large ibuf:large
UNIT_RUNS_LONG := rob:small ibuf:small

.PHONY: all lint elab test test-unit test-top test-long perf power-idle coverage model mutants clean

all: lint test elab

# Lint: Verilator -Wall and slang on both builds, Verible formatting of every source
lint:
	@set -e; for build in large small; do \
	  defs=; sdefs=; \
	  if [ $$build = small ]; then defs=+define+LFA_SMALL; sdefs="-D LFA_SMALL"; fi; \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR) --lint-only -Wall --quiet-stats $$defs rtl/lint_waivers.vlt $(RTL_F) $(MACRO_F) --top-module lfa_top; \
	  echo "lint: slang $$build"; \
	  $(SLANG) -q $$sdefs $(RTL_F) $(MACRO_F) --top lfa_top; \
	done
	@echo "lint: verible-verilog-format"; \
	command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format is not installed"; exit 1; }; \
	status=0; \
	for file in $$(find rtl dv formal -name '*.sv' -o -name '*.svh' | sort); do \
	  errors=$$(verible-verilog-format --flagfile=.verible-format --verify $$file 2>&1 > /dev/null) || \
	    { echo "lint: $$file is not formatted"; status=1; continue; }; \
	  if [ -n "$$errors" ]; then echo "$$errors"; echo "lint: $$file does not parse"; status=1; fi; \
	done; \
	exit $$status
	@echo "lint: PASSED"

# Elaboration check in Yosys: latches, loops, undriven and multiply driven nets
elab:
	@scripts/elab.sh large $(BUILD)/elab-large & large=$$!; \
	scripts/elab.sh small $(BUILD)/elab-small & small=$$!; \
	status=0; wait $$large || status=1; wait $$small || status=1; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; exit 1; fi
	@echo "elab: PASSED"

# Unit testbenches and top-level tests, built with coverage, each run leaving its data file for
# make coverage. The two runners go side by side, because the long builds of each leave cores
# idle that the other can use; the unit output follows at the end.
test:
	@mkdir -p $(BUILD)
	@scripts/run_unit_tests.sh $(BUILD) $(UNIT_RUNS) > $(BUILD)/test-unit.out 2>&1 & unit=$$!; \
	scripts/run_top_tests.sh $(BUILD) dv/tests.list dv/known_issues.list; top=$$?; \
	wait $$unit; units=$$?; cat $(BUILD)/test-unit.out; \
	if [ $$top -ne 0 ] || [ $$units -ne 0 ]; then echo "test: FAILED"; exit 1; fi

test-unit:
	@scripts/run_unit_tests.sh $(BUILD) $(UNITS_WITH_TB)

test-top:
	@scripts/run_top_tests.sh $(BUILD) dv/tests.list dv/known_issues.list

# Longer runs of the same tests, outside CI
test-long:
	@scripts/run_unit_tests.sh $(BUILD) $(UNIT_RUNS_LONG); units=$$?; \
	scripts/run_top_tests.sh $(BUILD) dv/tests_long.list dv/known_issues.list; top=$$?; \
	[ $$units -eq 0 ] && [ $$top -eq 0 ]

# Throughput, latency and loss targets at full length; the long list holds these runs
perf: test-long

# Line, branch and cover-point coverage from the data of make test; it runs the tests itself
# only when no data from a run of the present tree exists
coverage:
	@scripts/coverage.sh $(BUILD) $(UNIT_RUNS)

# Share of flop bits with an open clock per idle cycle, large build, outside CI
power-idle:
	@scripts/power_idle.sh large $(BUILD)/power-large

include model/model.mk
include syn/syn.mk
include formal/formal.mk
include mutants/mutants.mk
include pnr/pnr.mk

clean:
	rm -rf $(BUILD)
