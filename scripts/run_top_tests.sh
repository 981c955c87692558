#!/usr/bin/env bash
# Build the testbench per build (two or four adapters) and run the test list in parallel.
# A test named in the known-issues list is run and reported but does not fail the run.
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
build_root=$1
list=$2
known=$3
cores=${LFA_JOBS:-$(nproc)}
[ -f "$list" ] || { echo "FAIL: $list is missing"; exit 1; }
[ -f dv/dv.f ] || { echo "FAIL: dv/dv.f is missing"; exit 1; }
builds=$(awk '!/^#/ && NF {print $3}' "$list" | sort -u)
[ -n "$builds" ] || { echo "FAIL: $list names no test"; exit 1; }

build_one() {
  local build=$1 dir=$build_root/top-$1 defs=""
  case $build in
    large) ;;
    small) defs="+define+LFA_SMALL" ;;
    large4) defs="+define+LFA_TB_PORTS=4" ;;
    small4) defs="+define+LFA_SMALL +define+LFA_TB_PORTS=4" ;;
    *) echo "FAIL top $build: unknown build"; return 1 ;;
  esac
  mkdir -p "$dir"
  verilator --binary --timing --assert -Wno-fatal -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" -j 4 $defs \
    --x-assign unique --x-initial unique -Mdir "$dir/obj" -o Vtb \
    -f rtl/lfa.f -f rtl/macros.f -f dv/dv.f > "$dir/build.log" 2>&1 ||
    { tail -20 "$dir/build.log"; echo "FAIL top $build: build error"; }
}

run_one() {
  local name=$1 seed=$2 build=$3 limit=$4
  local exe=$build_root/top-$build/obj/Vtb log=$build_root/top-$build/$1-$2.log
  if [ ! -x "$exe" ]; then
    echo "FAIL $name $build seed $seed: no executable"
    return 1
  fi
  timeout "$limit" "$exe" +test="$name" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" > "$log" 2>&1
  local rc=$?
  local listed
  listed=$(awk -v n="$name" '$1 == n' "$known")
  if [ $rc -eq 0 ] && tail -20 "$log" | grep -q "TEST PASSED"; then
    if [ -n "$listed" ]; then
      echo "PASS $name $build seed $seed (listed as a known issue, now passes)"
    else
      echo "PASS $name $build seed $seed"
    fi
  elif [ -n "$listed" ]; then
    echo "KNOWN $name $build seed $seed (exit $rc): listed in $known"
  else
    tail -8 "$log"
    echo "FAIL $name $build seed $seed (exit $rc)"
    return 1
  fi
}
export -f build_one run_one
export build_root known

echo "$builds" | xargs -P 2 -L 1 bash -c 'build_one "$0"'
awk '!/^#/ && NF {print $1, $2, $3, $4}' "$list" |
  xargs -P "$cores" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"'
