#!/usr/bin/env bash
# Build the testbench per build (two or four adapters) and run the test list in parallel.
# A test named in the known-issues list is run and reported but does not fail the run.
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
build_root=$1
list=$2
known=$3
cores=${LFA_JOBS:-$(nproc)}
source "$LFA_ROOT/scripts/lfa_build.sh"
[ -f "$list" ] || { echo "FAIL: $list is missing"; exit 1; }
[ -f dv/dv.f ] || { echo "FAIL: dv/dv.f is missing"; exit 1; }
builds=$(awk '!/^#/ && NF {print $3}' "$list" | sort -u)
[ -n "$builds" ] || { echo "FAIL: $list names no test"; exit 1; }

# Each build in a copy of the tree, the same as the reference copies of make mutants
build_one() {
  local dir=$build_root/top-$1
  copy_tree "$dir"
  if build_tree "$dir" top top "$1"; then
    echo "built top $1: $(cpu_of "$dir/build.time") s CPU"
  else
    tail -20 "$dir/build.log"
    echo "FAIL top $1: build error"
  fi
}

run_one() {
  local name=$1 seed=$2 build=$3 limit=$4
  local exe=$build_root/top-$build/obj/Vtb log=$build_root/top-$build/$1-$2.log
  if [ ! -x "$exe" ]; then
    echo "FAIL $name $build seed $seed: no executable"
    return 1
  fi
  rm -f "$log.dat"
  { time run_limited "$limit" "$exe" +test="$name" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +verilator+coverage+file+"$log.dat" > "$log" 2>&1; } 2> "$log.time"
  local rc=$?
  local listed cpu
  listed=$(awk -v n="$name" '$1 == n' "$known")
  cpu="$(cpu_of "$log.time") s CPU"
  if [ $rc -eq 0 ] && tail -20 "$log" | grep -q "TEST PASSED"; then
    if [ -n "$listed" ]; then
      echo "PASS $name $build seed $seed, $cpu (listed as a known issue, now passes)"
    else
      echo "PASS $name $build seed $seed, $cpu"
    fi
  elif [ -n "$listed" ]; then
    echo "KNOWN $name $build seed $seed (exit $rc), $cpu: listed in $known"
  else
    tail -8 "$log"
    echo "FAIL $name $build seed $seed (exit $rc), $cpu"
    return 1
  fi
}
export -f build_one run_one copy_tree build_tree cpu_of reuse_objects tree_current run_limited
export build_root known TIMEFORMAT

# Longest time limit first, so that the long tests do not finish last on their own
echo "$builds" | xargs -P $((cores / 2 > 0 ? cores / 2 : 1)) -L 1 bash -c 'build_one "$0"'
awk '!/^#/ && NF {print $1, $2, $3, $4}' "$list" | sort -s -k4,4nr |
  xargs -P "$cores" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"'
