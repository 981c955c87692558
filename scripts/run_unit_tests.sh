#!/usr/bin/env bash
# Build and run the unit testbenches (dv/unit/<unit>/tb_lfa_<unit>.sv) on both builds
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
build_root=$1
shift
seeds=${UNIT_SEEDS:-"1 2"}
cores=${LFA_JOBS:-$(nproc)}
fail=0
source "$LFA_ROOT/scripts/lfa_build.sh"

# Each testbench in a copy of the tree, the same as the reference copies of make mutants
build_one() {
  local dir=$build_root/unit-$1-$2
  copy_tree "$dir"
  build_tree "$dir" unit "$1" "$2" && echo "built unit $1 $2: $(cpu_of "$dir/build.time") s CPU"
}

run_one() {
  local unit=$1 build=$2 seed=$3 dir=$build_root/unit-$1-$2
  local log=$dir/seed$seed.log
  if [ ! -x "$dir/obj/Vtb" ]; then
    echo "FAIL unit $unit $build seed $seed: no executable (see $dir/build.log)"
    return 1
  fi
  rm -f "$log.dat"
  { time run_limited 600 "$dir/obj/Vtb" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +verilator+coverage+file+"$log.dat" > "$log" 2>&1; } 2> "$log.time"
  local rc=$?
  if [ $rc -eq 0 ] && tail -20 "$log" | grep -q "TEST PASSED"; then
    echo "PASS unit $unit $build seed $seed, $(cpu_of "$log.time") s CPU"
  else
    tail -5 "$log"
    echo "FAIL unit $unit $build seed $seed (exit $rc)"
    return 1
  fi
}
export -f build_one run_one copy_tree build_tree cpu_of reuse_objects tree_current run_limited
export build_root TIMEFORMAT

# Each argument is a unit, run on both builds, or unit:build for one build only
for entry in "$@"; do
  unit=${entry%%:*}
  [ -f dv/unit/$unit/tb_lfa_$unit.sv ] || { echo "FAIL unit $unit: testbench missing"; fail=1; }
done
pairs=$(for entry in "$@"; do
  if [ "${entry#*:}" != "$entry" ]; then echo "${entry%%:*} ${entry#*:}"; else echo "$entry large"; echo "$entry small"; fi
done)

# Builds, then runs, in parallel
printf '%s\n' "$pairs" | xargs -P $((cores / 2 > 0 ? cores / 2 : 1)) -L 1 bash -c 'build_one "$0" "$1"'

printf '%s\n' "$pairs" | while read -r unit build; do
  for seed in $seeds; do
    echo "$unit $build $seed"
  done
done | xargs -P "$cores" -L 1 bash -c 'run_one "$0" "$1" "$2"' || fail=1
exit $fail
