#!/usr/bin/env bash
# Build and run the unit testbenches (dv/unit/<unit>/tb_lfa_<unit>.sv) on both builds
set -uo pipefail
build_root=$1
shift
jobs=$(( $(nproc) > 4 ? 4 : $(nproc) ))
seeds="1 2 3"
fail=0
for unit in "$@"; do
  for build in large small; do
    tb=dv/unit/$unit/tb_lfa_$unit.sv
    if [ ! -f "$tb" ]; then
      echo "FAIL unit $unit: $tb is missing"
      fail=1
      continue
    fi
    dir=$build_root/unit-$unit-$build
    defs=""
    [ "$build" = small ] && defs="+define+LFA_SMALL"
    mkdir -p "$dir"
    if ! verilator --binary --timing --assert -Wno-fatal -O2 -j "$jobs" $defs \
        --x-assign unique --x-initial unique -Mdir "$dir/obj" \
        -f rtl/lfa.f -f rtl/macros.f dv/unit/$unit/*.sv \
        --top-module tb_lfa_$unit > "$dir/build.log" 2>&1; then
      tail -20 "$dir/build.log"
      echo "FAIL unit $unit $build: build error"
      fail=1
      continue
    fi
    for seed in $seeds; do
      log=$dir/seed$seed.log
      timeout 300 "$dir/obj/Vtb_lfa_$unit" +seed=$seed +verilator+rand+reset+2 \
        +verilator+seed+$seed > "$log" 2>&1
      rc=$?
      if [ $rc -eq 0 ] && tail -5 "$log" | grep -q "TEST PASSED"; then
        echo "PASS unit $unit $build seed $seed"
      else
        tail -5 "$log"
        echo "FAIL unit $unit $build seed $seed (exit $rc)"
        fail=1
      fi
    done
  done
done
exit $fail
