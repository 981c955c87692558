# Proofs of lfa_rob and lfa_egrant (make formal) and their checkers in simulation (make formal-sim)

export LFA_ROOT ?= $(CURDIR)
BUILD ?= $(CURDIR)/build
VERILATOR ?= verilator
MACRO_F ?= -f rtl/macros.f
FORMAL_DIR ?= $(BUILD)/formal
SBY ?= sby
FORMAL_JOBS ?= $(or $(LFA_JOBS),$(shell nproc))
FORMAL_SIM_CYCLES ?= 6000
FORMAL_SIM_SEEDS ?= 1 2 3

# sby file:task, one proof, bounded check or cover run each, the longest first. Each task stops
# at the timeout of its sby file; the wall-clock limit here only catches a run that hangs
# outside the solver.
FORMAL_TASKS := \
  lfa_rob:core \
  lfa_rob:reach \
  lfa_egrant:bound \
  lfa_egrant:reach \
  lfa_egrant:core \
  lfa_egrant:pool \
  lfa_rob:gates \
  lfa_rob:egress \
  lfa_rob:local \
  lfa_egrant:gates \
  lfa_egrant:space
FORMAL_LIMIT ?= 1200

# Deeper bounded checks outside CI (make formal-deep), as sby file:task:depth. They run from a
# copy of the sby file with only the depth and timeout changed.
FORMAL_DEEP_TASKS := \
  lfa_rob:core:12 \
  lfa_egrant:bound:32 \
  lfa_egrant:core:21
FORMAL_DEEP_TIMEOUT ?= 5400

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

.PHONY: formal formal-one formal-deep formal-sim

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
	  case "$$status" in PASS*) ;; *) fail=1; echo "formal: $$run $${status:-MISSING}" ;; esac; \
	done; \
	python3 formal/lfa_gate_check.py $(FORMAL_DIR) || fail=1; \
	if [ $$fail -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: PASSED"

# One task, FORMAL_RUN=file:task or file:task:depth. With a depth the sby file is read from a
# copy in which only that task's depth and the timeout differ.
formal-one:
	@file=$$(echo $(FORMAL_RUN) | cut -d: -f1); task=$$(echo $(FORMAL_RUN) | cut -d: -f2); \
	depth=$$(echo $(FORMAL_RUN) | cut -d: -f3); \
	dir=$(FORMAL_DIR)/$${file}_$$task$${depth:+_$$depth}; \
	rm -rf $$dir $$dir.log; \
	start=$$(date +%s); \
	if [ -n "$$depth" ]; then \
	  sed -e "s/^$$task: depth .*/$$task: depth $$depth/" -e "s/^timeout .*/timeout $(FORMAL_DEEP_TIMEOUT)/" \
	    formal/$$file.sby > $$dir.sby; \
	  cd formal && /usr/bin/time -f '%U %S' -o $$dir.time timeout $$(( $(FORMAL_DEEP_TIMEOUT) + 300 )) \
	    nice -n 10 $(SBY) -f -d $$dir -T $$task < $$dir.sby > $$dir.log 2>&1; \
	else \
	  cd formal && /usr/bin/time -f '%U %S' -o $$dir.time timeout $(FORMAL_LIMIT) \
	    nice -n 10 $(SBY) -f -d $$dir $$file.sby $$task > $$dir.log 2>&1; \
	fi; \
	status=$$(head -n 1 $$dir/status 2>/dev/null | cut -d' ' -f1); \
	mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2>/dev/null); \
	bound=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null); \
	limit=$$(awk '$$1 == "timeout" {print $$2}' $$dir/config.sby 2>/dev/null); \
	case $$mode in \
	  prove) what="proof by k-induction of depth $$bound" ;; \
	  bmc) what="bounded check to depth $$bound, nothing proved beyond it" ;; \
	  cover) what="cover to depth $$bound" ;; \
	  *) what="mode $${mode:-unknown}" ;; \
	esac; \
	echo "formal: $(FORMAL_RUN) $${status:-NO STATUS}, $$what, $$(( $$(date +%s) - start )) s wall," \
	  "$$(awk '{printf "%.0f", $$1 + $$2}' $$dir.time 2>/dev/null) s CPU, timeout $${limit:-none} s"

# Deeper bounded checks, outside CI
formal-deep:
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(FORMAL_DEEP_TASKS) | xargs -P $(FORMAL_JOBS) -I{} \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-one FORMAL_RUN={}; \
	fail=0; \
	for run in $(FORMAL_DEEP_TASKS); do \
	  dir=$(FORMAL_DIR)/$$(echo $$run | tr : _); \
	  case "$$(head -n 1 $$dir/status 2>/dev/null)" in PASS*) ;; *) fail=1 ;; esac; \
	done; \
	if [ $$fail -ne 0 ]; then echo "formal-deep: FAILED"; exit 1; fi; \
	echo "formal-deep: PASSED"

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
