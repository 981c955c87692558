# Synthesis, static timing and power of the large build on ASAP7

SYN_BUILD ?= $(BUILD)/syn
SYN_FLOW = $(SYN_BUILD)/flow
SYN_RESULTS = $(SYN_FLOW)/results/asap7/lfa/base
# The flow keeps the Yosys netlist as 1_2_yosys.v and writes 1_synth.odb, not a netlist
SYN_NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v
SYN_REPORTS = $(SYN_BUILD)/reports
SYN_ACTIVITY = $(SYN_BUILD)/activity
SYN_THREADS ?= 2
SYN_NICE := nice -n 10
SYN_FLOW_MAKE = $(SYN_NICE) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(LFA_ROOT)/syn/config.mk \
	WORK_HOME=$(SYN_FLOW) NUM_CORES=$(SYN_THREADS) TMPDIR=/tmp
SYN_LIB_FILES = $(shell $(MAKE) -s -C $(FLOW_HOME) DESIGN_CONFIG=$(LFA_ROOT)/syn/config.mk \
	WORK_HOME=$(SYN_FLOW) print-$(1)_LIB_FILES | sed -n "s/^$(1)_LIB_FILES: //p")

# Activity windows
# Idle is the register test once both adapters are synchronised (cycle 2300) and before
# it ends. Full load is one 64 KB flow each way at host line rate, 3000 cycles after the
# first ingress beat of adapter 0, once the credit loop has filled the links. The long
# random test is not used, because ingress took a beat every cycle in its windows while
# egress delivered only about one beat in eight.
SYN_IDLE_TEST ?= registers
SYN_IDLE_START ?= 2300
SYN_IDLE_CYCLES ?= 1900
SYN_FULL_TEST ?= throughput_pair
SYN_FULL_START ?= 3000
SYN_FULL_CYCLES ?= 5000
SYN_SIM_PERIOD := 10000
SYN_PERIOD := 3000
SYN_VCD_SCOPE := lfa_power_tb.u_tb.g_adapter[0].u_dut
# Share of flop outputs that must take their activity from the simulation
SYN_ANNOTATED_MIN ?= 90

.PHONY: synth synth-netlist synth-sim synth-activity synth-sta synth-power \
	synth-report synth-check-tools synth-check-netlist

# The netlist comes first because the activity is mapped onto its names
synth: synth-netlist
	@$(MAKE) --no-print-directory synth-activity
	@$(MAKE) --no-print-directory synth-sta
	@$(MAKE) --no-print-directory synth-report

# Activity and power again on the netlist that is there, without synthesis
synth-power: synth-activity
	@$(MAKE) --no-print-directory synth-sta
	@$(MAKE) --no-print-directory synth-report

synth-check-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }
	@for tool in yosys sta $(VERILATOR) python3; do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool is missing"; exit 1; }; \
	done

synth-check-netlist: synth-check-tools
	@test -s $(SYN_NETLIST) || { echo "synth: $(SYN_NETLIST) is missing, run make synth-netlist"; exit 1; }

# Flow synthesis
# The stack limit is lifted because Yosys crashed with a segmentation fault in opt_clean
# on the flattened large build under the default 8 MB stack.
synth-netlist: synth-check-tools
	@mkdir -p $(SYN_FLOW)
	@ulimit -s unlimited; start=$$(date +%s); \
	$(SYN_FLOW_MAKE) synth > $(SYN_BUILD)/flow.log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/flow.log; echo "synth: flow synthesis failed, see $(SYN_BUILD)/flow.log"; exit 1; }; \
	echo "synth: flow synthesis took $$(( $$(date +%s) - start )) s"
	@test -s $(SYN_NETLIST) || { echo "synth: $(SYN_NETLIST) is missing"; exit 1; }

# RTL simulation
synth-sim: synth-check-tools
	@mkdir -p $(SYN_ACTIVITY)
	@grep -v -- --top-module dv/dv.f > $(SYN_ACTIVITY)/dv.f
	$(SYN_NICE) $(VERILATOR) --binary --timing --assert -Wno-fatal -O2 -j $(SYN_THREADS) --trace \
	  --x-assign unique --x-initial unique -Mdir $(SYN_ACTIVITY)/obj -o Vpower \
	  $(RTL_F) $(MACRO_F) -f $(SYN_ACTIVITY)/dv.f syn/lfa_power_tb.sv --top-module lfa_power_tb \
	  > $(SYN_ACTIVITY)/build.log 2>&1 || { tail -20 $(SYN_ACTIVITY)/build.log; exit 1; }
	cd $(SYN_ACTIVITY) && $(SYN_NICE) ./obj/Vpower +test=$(SYN_IDLE_TEST) +seed=1 +verilator+rand+reset+2 \
	  +power_window=idle +power_start=$(SYN_IDLE_START) +power_cycles=$(SYN_IDLE_CYCLES) \
	  +power_vcd=idle-rtl.vcd > idle.log 2>&1 || { tail -5 idle.log; exit 1; }; grep "^power:" idle.log; ! grep -q "cut short" idle.log
	cd $(SYN_ACTIVITY) && $(SYN_NICE) ./obj/Vpower +test=$(SYN_FULL_TEST) +seed=1 +verilator+rand+reset+2 \
	  +power_window=traffic +power_start=$(SYN_FULL_START) +power_cycles=$(SYN_FULL_CYCLES) \
	  +power_vcd=full-rtl.vcd > full.log 2>&1 || { tail -5 full.log; exit 1; }; grep "^power:" full.log; ! grep -q "cut short" full.log

# Simulation activity on the netlist names
# The RTL dumps are removed once mapped, because the full-load one holds both adapters and
# is several hundred megabytes.
synth-activity: synth-sim synth-check-netlist
	@for load in idle full; do \
	  $(SYN_NICE) python3 syn/vcd_flat.py $(SYN_ACTIVITY)/$$load-rtl.vcd $(SYN_ACTIVITY)/$$load.vcd \
	    --scope '$(SYN_VCD_SCOPE)' --netlist $(SYN_NETLIST) --liberty $(call SYN_LIB_FILES,WC) \
	    --sim-period $(SYN_SIM_PERIOD) --period $(SYN_PERIOD) \
	    --unmapped $(SYN_ACTIVITY)/$$load-unmapped.txt || exit 1; \
	  rm -f $(SYN_ACTIVITY)/$$load-rtl.vcd; \
	done

# Static timing and power, one corner at a time
# Each power figure is a run of its own, so that no activity of one load is left over
# in the other.
define SYN_STA_CORNER
	@libs="$(call SYN_LIB_FILES,$(1))"; \
	test -n "$$libs" || { echo "synth: no liberty files for $(1)"; exit 1; }; \
	for step in timing power-idle power-full; do \
	  echo "synth: OpenSTA $$step at $(1)"; \
	  LFA_STEP=$${step%%-*} LFA_LOAD=$${step#power-} LFA_VCD=$(SYN_ACTIVITY)/$${step#power-}.vcd \
	  LFA_ANNOTATED_MIN=$(SYN_ANNOTATED_MIN) LFA_CORNER=$(1) LFA_LIB_FILES="$$libs" \
	  LFA_NETLIST=$(SYN_NETLIST) LFA_SDC=syn/constraints.sdc LFA_REPORTS=$(SYN_REPORTS) \
	  $(SYN_NICE) sta -no_init -no_splash -exit syn/timing.tcl > $(SYN_REPORTS)/$(1)-$$step.log 2>&1 || \
	    { tail -5 $(SYN_REPORTS)/$(1)-$$step.log; echo "synth: OpenSTA $$step failed at $(1)"; exit 1; }; \
	  grep "annotated from the VCD" $(SYN_REPORTS)/$(1)-$$step.log || true; \
	done
endef

synth-sta: synth-check-netlist
	@rm -rf $(SYN_REPORTS); mkdir -p $(SYN_REPORTS)
	@for load in idle full; do \
	  test -s $(SYN_ACTIVITY)/$$load.vcd || { echo "synth: no $$load activity, run make synth-activity"; exit 1; }; \
	done
	$(call SYN_STA_CORNER,WC)
	$(call SYN_STA_CORNER,BC)

synth-report:
	@python3 syn/report.py $(SYN_REPORTS) --annotated-min $(SYN_ANNOTATED_MIN)
