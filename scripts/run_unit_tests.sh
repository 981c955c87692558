#!/usr/bin/env bash
# Build and run the unit testbenches (dv/unit/<unit>/tb_lfa_<unit>.sv) on both builds
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
build_root=$1
shift
seeds=${UNIT_SEEDS:-"1 2"}
cores=${LFA_JOBS:-$(nproc)}
fail=0

build_one() {
  local unit=$1 build=$2 dir=$build_root/unit-$1-$2 defs="" cdefs="-I$LFA_ROOT/sw"
  [ "$build" = small ] && defs="+define+LFA_SMALL" && cdefs="$cdefs -DLFA_SMALL"
  mkdir -p "$dir"
  # C sources next to a testbench (DPI) are compiled with the register header
  verilator --binary --timing --assert -Wno-fatal -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" -O2 -j 2 $defs \
    --x-assign unique --x-initial unique -Mdir "$dir/obj" -o Vtb -CFLAGS "$cdefs" \
    -f rtl/lfa.f -f rtl/macros.f dv/unit/"$unit"/*.sv $(ls dv/unit/"$unit"/*.c 2>/dev/null) \
    --top-module tb_lfa_"$unit" > "$dir/build.log" 2>&1
}

run_one() {
  local unit=$1 build=$2 seed=$3 dir=$build_root/unit-$1-$2
  local log=$dir/seed$seed.log
  if [ ! -x "$dir/obj/Vtb" ]; then
    echo "FAIL unit $unit $build seed $seed: no executable (see $dir/build.log)"
    return 1
  fi
  timeout 600 "$dir/obj/Vtb" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && tail -20 "$log" | grep -q "TEST PASSED"; then
    echo "PASS unit $unit $build seed $seed"
  else
    tail -5 "$log"
    echo "FAIL unit $unit $build seed $seed (exit $rc)"
    return 1
  fi
}
export -f build_one run_one
export build_root

for unit in "$@"; do
  [ -f dv/unit/$unit/tb_lfa_$unit.sv ] || { echo "FAIL unit $unit: testbench missing"; fail=1; }
done

# Builds, then runs, in parallel
for unit in "$@"; do
  for build in large small; do
    echo "$unit $build"
  done
done | xargs -P $(( cores / 2 > 0 ? cores / 2 : 1 )) -L 1 bash -c 'build_one "$0" "$1"'

for unit in "$@"; do
  for build in large small; do
    for seed in $seeds; do
      echo "$unit $build $seed"
    done
  done
done | xargs -P "$cores" -L 1 bash -c 'run_one "$0" "$1" "$2"' || fail=1
exit $fail
