# Layout of the units on ASAP7 and gate-level checks of the small build

PNR_BUILD ?= $(BUILD)/pnr
PNR_CORES ?= 3
PNR_NICE := nice -n 5
# Layout runs as unit:size, one at a time
PNR_RUNS ?= lfa_icred:small lfa_egrant:small lfa_ibuf:small lfa_pwr_csr:small lfa_seg:small \
	lfa_rob:tiny lfa_lrx:tiny lfa_ltx:tiny
PNR_FLOW = $(PNR_NICE) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(LFA_ROOT)/pnr/config.mk \
	LFA_UNIT=$(1) LFA_SIZE=$(2) WORK_HOME=$(PNR_BUILD)/$(1)-$(2) NUM_CORES=$(PNR_CORES) TMPDIR=/tmp

GATE_BUILD ?= $(BUILD)/gate
GATE_FLOW = $(GATE_BUILD)/flow
GATE_NETLIST ?= $(GATE_FLOW)/results/asap7/lfa_top_small/base/1_2_yosys.v
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SIM = $(GATE_BUILD)/sim
GATE_LIBRARY = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_COMBINATIONAL = asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
GATE_SEQUENTIAL = asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
GATE_MODELS = asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v
GATE_SEQUENTIAL_MODEL = asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_YOSYS_ENV = GATE_LIBRARY=$(GATE_LIBRARY) GATE_COMBINATIONAL="$(GATE_COMBINATIONAL)" \
	GATE_SEQUENTIAL=$(GATE_SEQUENTIAL) GATE_MACROS="$(wildcard rtl/macros/fake*.sv)"
GATE_TEST ?= smoke
GATE_SEED ?= 21

.PHONY: pnr pnr-run pnr-report pnr-check-tools gate-synth gate-check-netlist gate-sim gate-x

pnr-check-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "pnr: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }
	@for tool in yosys openroad python3; do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool is missing"; exit 1; }; \
	done

# Every run of the split in turn, then the checks of all of them
pnr: pnr-check-tools
	@for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-run PNR_UNIT=$${run%%:*} PNR_SIZE=$${run##*:} || exit 1; \
	done
	@$(MAKE) --no-print-directory pnr-report

# One layout, from synthesis to the final report
# The stack limit is lifted as in make synth-netlist.
pnr-run: pnr-check-tools
	@test -n "$(PNR_UNIT)" && test -n "$(PNR_SIZE)" || { echo "pnr: set PNR_UNIT and PNR_SIZE"; exit 1; }
	@mkdir -p $(PNR_BUILD)/$(PNR_UNIT)-$(PNR_SIZE)
	@echo "pnr: $(PNR_UNIT) $(PNR_SIZE), log in $(PNR_BUILD)/$(PNR_UNIT)-$(PNR_SIZE)/flow.log"
	@ulimit -s unlimited; start=$$(date +%s); \
	$(call PNR_FLOW,$(PNR_UNIT),$(PNR_SIZE)) finish > $(PNR_BUILD)/$(PNR_UNIT)-$(PNR_SIZE)/flow.log 2>&1 || \
	  { tail -20 $(PNR_BUILD)/$(PNR_UNIT)-$(PNR_SIZE)/flow.log; echo "pnr: the flow failed on $(PNR_UNIT) $(PNR_SIZE)"; exit 1; }; \
	echo "pnr: $(PNR_UNIT) $(PNR_SIZE) took $$(( $$(date +%s) - start )) s"

pnr-report:
	@python3 pnr/report.py $(PNR_BUILD) $(PNR_RUNS)

# Flow synthesis of the whole small build, for the gate-level checks
gate-synth: pnr-check-tools
	@mkdir -p $(GATE_FLOW)
	@ulimit -s unlimited; start=$$(date +%s); \
	$(PNR_NICE) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(LFA_ROOT)/pnr/config.mk LFA_UNIT=lfa_top LFA_SIZE=small \
	  WORK_HOME=$(GATE_FLOW) NUM_CORES=1 TMPDIR=/tmp synth > $(GATE_BUILD)/synth.log 2>&1 || \
	  { tail -20 $(GATE_BUILD)/synth.log; echo "gate: flow synthesis failed, see $(GATE_BUILD)/synth.log"; exit 1; }; \
	echo "gate: flow synthesis took $$(( $$(date +%s) - start )) s"
	@test -s $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing"; exit 1; }

gate-check-netlist:
	@test -s $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make gate-synth"; exit 1; }
	@test -d $(GATE_CELLS) || { echo "gate: $(GATE_CELLS) is missing"; exit 1; }

# One top-level test on the netlist of the small build, two adapters, in Verilator. The
# combinational cells become their Liberty functions once these are proven equal to the
# PDK models. Flops, latches and clock gates run on the PDK models, the macros on the
# project's models. Both adapters share one hierarchical build of the netlist. The
# formal checkers are left out, because they bind to RTL modules that the flat netlist
# no longer has.
# Verilation runs as its own serial make step, because the generated rule that verilates
# the netlist block names two targets and ran twice at once under make -j 2.
gate-sim: gate-check-netlist
	@command -v $(VERILATOR) > /dev/null || { echo "gate: $(VERILATOR) is missing"; exit 1; }
	@command -v $(YOSYS) > /dev/null || { echo "gate: $(YOSYS) is missing"; exit 1; }
	@rm -rf $(GATE_SIM)/models; mkdir -p $(GATE_SIM)/models
	@for model in $(GATE_MODELS); do \
	  sed -e '/^\s*specify/,/^\s*endspecify/d' -e '/^primitive/,/^endprimitive/d' $(GATE_CELLS)/$$model \
	    > $(GATE_SIM)/models/$$model; \
	done
	@$(GATE_YOSYS_ENV) GATE_MODELS=$(GATE_SIM)/models $(YOSYS) -q -l $(GATE_SIM)/cells.log \
	  -c dv/gate/lfa_gate_cells.tcl > /dev/null 2>&1 || \
	  { tail -3 $(GATE_SIM)/cells.log; \
	    echo "gate: the cell check failed at $$(sed -n 's/^cell: //p' $(GATE_SIM)/cells.log | tail -1)"; exit 1; }
	@sed -n "s/^cells: /gate: /p" $(GATE_SIM)/cells.log
	@start=$$(date +%s); \
	$(GATE_YOSYS_ENV) GATE_NETLIST=$(GATE_NETLIST) GATE_FLAT=$(GATE_SIM)/lfa_top_flat.v \
	  $(PNR_NICE) $(YOSYS) -q -l $(GATE_SIM)/flat.log -c dv/gate/lfa_gate_flat.tcl > /dev/null 2>&1 || \
	  { tail -5 $(GATE_SIM)/flat.log; echo "gate: flattening the netlist failed"; exit 1; }; \
	echo "gate: flat netlist took $$(( $$(date +%s) - start )) s"
	@echo "gate: building the netlist testbench, log in $(GATE_SIM)/build.log"
	@rm -rf $(GATE_SIM)/obj; date +%s > $(GATE_SIM)/build.start
	@$(PNR_NICE) $(VERILATOR) --cc --exe --main --timing --hierarchical --assert -Wno-fatal -Wno-lint \
	  -Wno-style -Wno-SPECIFYIGN +define+LFA_SMALL --x-assign unique --x-initial unique \
	  -Mdir $(GATE_SIM)/obj -o Vgate dv/gate/lfa_gate.vlt \
	  rtl/pkg/lfa_pkg.sv $(GATE_SIM)/lfa_top_flat.v $(GATE_CELLS)/$(GATE_SEQUENTIAL_MODEL) \
	  $(MACRO_F) +incdir+dv/tb dv/tb/lfa_tb_if.sv dv/tb/lfa_tb_pkg.sv dv/tb/lfa_tb_top.sv \
	  dv/model/lfa_model.c --top-module lfa_tb_top --timescale 1ns/1ps -LDFLAGS -lz \
	  > $(GATE_SIM)/build.log 2>&1 || \
	  { tail -20 $(GATE_SIM)/build.log; echo "gate: netlist testbench build failed"; exit 1; }
	@$(PNR_NICE) $(MAKE) -C $(GATE_SIM)/obj -f Vlfa_tb_top_hier.mk hier_verilation >> $(GATE_SIM)/build.log 2>&1 || \
	  { tail -20 $(GATE_SIM)/build.log; echo "gate: verilation of the netlist testbench failed"; exit 1; }
	@$(PNR_NICE) $(MAKE) -j 2 -C $(GATE_SIM)/obj -f Vlfa_tb_top_hier.mk hier_build \
	  OPT_SLOW=-O0 OPT_FAST=-O0 OPT_GLOBAL=-O0 >> $(GATE_SIM)/build.log 2>&1 || \
	  { tail -20 $(GATE_SIM)/build.log; echo "gate: C++ build of the netlist testbench failed"; exit 1; }
	@echo "gate: build took $$(( $$(date +%s) - $$(cat $(GATE_SIM)/build.start) )) s"
	@cd $(GATE_SIM) && start=$$(date +%s); \
	timeout 3600 ./obj/Vgate +test=$(GATE_TEST) +seed=$(GATE_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(GATE_SEED) > $(GATE_TEST).log 2>&1; status=$$?; \
	echo "gate: $(GATE_TEST) seed $(GATE_SEED) ran $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ] && tail -20 $(GATE_TEST).log | grep -q "TEST PASSED"; then \
	  echo "gate-sim: $(GATE_TEST) on the small-build netlist PASSED"; \
	else \
	  tail -10 $(GATE_TEST).log; echo "gate-sim: $(GATE_TEST) on the small-build netlist FAILED (exit $$status)"; exit 1; \
	fi

# Reset from unknown values in Icarus, every register and macro output X at time zero
gate-x: gate-check-netlist
	@command -v iverilog > /dev/null || { echo "gate: iverilog is missing"; exit 1; }
	@mkdir -p $(GATE_BUILD)/x
	@$(PNR_NICE) iverilog -g2012 -DLFA_SMALL -o $(GATE_BUILD)/x/gate_x.vvp -s lfa_gate_x_tb \
	  rtl/pkg/lfa_pkg.sv $(GATE_NETLIST) $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  $(MACRO_F) dv/gate/lfa_gate_x_tb.sv > $(GATE_BUILD)/x/build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GATE_BUILD)/x/build.log | tail -20; echo "gate-x: Icarus build failed"; exit 1; }
	@cd $(GATE_BUILD)/x && start=$$(date +%s); \
	timeout 3600 $(PNR_NICE) vvp -n gate_x.vvp > run.log 2>&1; status=$$?; \
	echo "gate-x: ran $$(( $$(date +%s) - start )) s"; grep "^gate-x:" run.log; \
	if [ $$status -ne 0 ] || ! grep -q "^gate-x: PASSED" run.log; then \
	  tail -10 run.log; echo "gate-x: FAILED (exit $$status)"; exit 1; \
	fi
