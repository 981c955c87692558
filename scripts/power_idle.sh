#!/usr/bin/env bash
# Idle enable figure of one build: the idle simulation with the gate monitors
# bound in, the flop count from Yosys, and the script that combines them
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
build=$1
out=$2
mkdir -p "$out"
defs=""
[ "$build" = small ] && defs="+define+LFA_SMALL"

scripts/power_flops.sh "$build" "$out" & flops=$!

verilator --binary --timing --assert -Wno-fatal -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" \
  -O2 -j 2 $defs --x-assign unique --x-initial unique -Mdir "$out/obj" -o Vtb \
  -f rtl/lfa.f -f rtl/macros.f dv/power/lfa_power_pkg.sv dv/power/lfa_gate_mon.sv \
  dv/power/tb_lfa_power.sv --top-module tb_lfa_power > "$out/build.log" 2>&1 \
  || { wait $flops; echo "power-idle: FAILED: simulation build (log in $out/build.log)"; exit 1; }
timeout 1200 "$out/obj/Vtb" +verilator+rand+reset+2 +verilator+seed+1 > "$out/sim.log" 2>&1
sim=$?

wait $flops || { echo "power-idle: FAILED: flop count"; exit 1; }
[ $sim -eq 0 ] || { tail -5 "$out/sim.log"; echo "power-idle: FAILED: simulation (exit $sim)"; exit 1; }
scripts/power_idle.py "$out/flops.json" "$out/sim.log" "tb_lfa_power.g_port[0].u_dut." "$out/report.txt"
