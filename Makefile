# Lydd-FA build and check targets

export LFA_ROOT := $(CURDIR)
BUILD ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := -f rtl/lfa.f
MACRO_F := -f rtl/macros.f
UNITS_WITH_TB := icred rob egrant

.PHONY: all lint elab test test-unit test-top test-long perf model mutants clean

all: lint test elab

# Lint: Verilator -Wall and slang, both builds
lint:
	@set -e; for build in large small; do \
	  defs=; sdefs=; \
	  if [ $$build = small ]; then defs=+define+LFA_SMALL; sdefs="-D LFA_SMALL"; fi; \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR) --lint-only -Wall --quiet-stats $$defs rtl/lint_waivers.vlt $(RTL_F) $(MACRO_F) --top-module lfa_top; \
	  echo "lint: slang $$build"; \
	  $(SLANG) -q $$sdefs $(RTL_F) $(MACRO_F) --top lfa_top; \
	done
	@echo "lint: PASSED"

# Elaboration check in Yosys: latches, loops, undriven and multiply driven nets
elab:
	@scripts/elab.sh large $(BUILD)/elab-large & large=$$!; \
	scripts/elab.sh small $(BUILD)/elab-small & small=$$!; \
	status=0; wait $$large || status=1; wait $$small || status=1; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; exit 1; fi
	@echo "elab: PASSED"

# Unit testbenches and top-level tests
test: test-unit test-top

test-unit:
	@scripts/run_unit_tests.sh $(BUILD) $(UNITS_WITH_TB)

test-top:
	@scripts/run_top_tests.sh $(BUILD) dv/tests.list dv/known_issues.list

# Longer runs of the same tests, outside CI
test-long:
	@scripts/run_top_tests.sh $(BUILD) dv/tests_long.list dv/known_issues.list

# Throughput, latency and loss targets at full length; the long list holds these runs
perf: test-long

include model/model.mk
include syn/syn.mk
include formal/formal.mk
include mutants/mutants.mk

clean:
	rm -rf $(BUILD)
