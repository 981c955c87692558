# Proofs of lfa_rob and lfa_egrant (make formal) and their checkers in simulation (make formal-sim)

export LFA_ROOT ?= $(CURDIR)
BUILD ?= $(CURDIR)/build
VERILATOR ?= verilator
MACRO_F ?= -f rtl/macros.f
FORMAL_DIR ?= $(BUILD)/formal
SBY ?= sby
FORMAL_JOBS ?= 2
FORMAL_SIM_CYCLES ?= 6000
FORMAL_SIM_SEEDS ?= 1 2 3

# sby file:task, one proof, bounded check or cover run each, the longest first
FORMAL_TASKS := \
  lfa_rob:core \
  lfa_egrant:bound \
  lfa_rob:reach \
  lfa_egrant:core \
  lfa_egrant:reach \
  lfa_egrant:pool \
  lfa_rob:gates \
  lfa_egrant:gates \
  lfa_egrant:space \
  lfa_rob:local \
  lfa_rob:egress

FORMAL_SIM_SRC := \
  rtl/pkg/lfa_pkg.sv \
  rtl/rob/lfa_rob_pkg.sv \
  rtl/common/lfa_ram_1r1w.sv \
  rtl/common/lfa_ram_sp.sv \
  rtl/common/lfa_clk_gate.sv \
  $(filter-out rtl/rob/lfa_rob_pkg.sv,$(wildcard rtl/rob/lfa_rob_*.sv)) \
  rtl/rob/lfa_rob.sv \
  $(wildcard rtl/egrant/lfa_egrant_*.sv) \
  rtl/egrant/lfa_egrant.sv \
  formal/lfa_rob_props.sv \
  formal/lfa_egrant_props.sv \
  formal/lfa_rob_out_props.sv \
  formal/lfa_gate_props.sv \
  formal/lfa_gate_stable_props.sv \
  formal/lfa_gate_helper_props.sv \
  formal/lfa_rob_bind.sv \
  formal/lfa_egrant_bind.sv \
  formal/lfa_formal_tb.sv

.PHONY: formal formal-one formal-sim

# The proofs replace each clock gate by a wire, which is sound only while every gate of rob and
# egrant has a hold check that its gates task proved, so the gate check runs after the tasks.
# Only a PASS status counts, so FAIL, ERROR, UNKNOWN, TIMEOUT and a task that never ran all fail.
formal:
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(FORMAL_JOBS) -I{} \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-one FORMAL_RUN={}; \
	fail=0; \
	for run in $(FORMAL_TASKS); do \
	  dir=$(FORMAL_DIR)/$$(echo $$run | tr : _); \
	  status=$$(cat $$dir/status 2>/dev/null | head -n 1); \
	  echo "formal: $$run $${status:-MISSING}"; \
	  case "$$status" in PASS*) ;; *) fail=1 ;; esac; \
	done; \
	python3 formal/lfa_gate_check.py $(FORMAL_DIR) || fail=1; \
	if [ $$fail -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: PASSED"

formal-one:
	@file=$${FORMAL_RUN%%:*}; task=$${FORMAL_RUN#*:}; \
	dir=$(FORMAL_DIR)/$${file}_$$task; \
	rm -rf $$dir $$dir.log; \
	cd formal && nice -n 10 $(SBY) -f -d $$dir $$file.sby $$task > $$dir.log 2>&1; \
	echo "formal: $(FORMAL_RUN) finished with $$?"

formal-sim:
	@mkdir -p $(FORMAL_DIR)/sim
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  -DLFA_TINY -Irtl/include -Iformal $(MACRO_F) --top-module lfa_formal_tb \
	  -GCYCLES=$(FORMAL_SIM_CYCLES) -Mdir $(FORMAL_DIR)/sim/obj $(FORMAL_SIM_SRC) \
	  > $(FORMAL_DIR)/sim/build.log 2>&1 || (tail -n 20 $(FORMAL_DIR)/sim/build.log; exit 1)
	@set -e; for seed in $(FORMAL_SIM_SEEDS); do \
	  log=$(FORMAL_DIR)/sim/seed$$seed.log; \
	  $(FORMAL_DIR)/sim/obj/Vlfa_formal_tb +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $$log 2>&1 || { tail -n 20 $$log; echo "formal-sim: FAILED (seed $$seed)"; exit 1; }; \
	  if grep -q '%Error' $$log; then tail -n 20 $$log; echo "formal-sim: FAILED (seed $$seed)"; exit 1; fi; \
	  echo "formal-sim: seed $$seed $$(grep '^cells sent' $$log)"; \
	done
	@echo "formal-sim: PASSED"
