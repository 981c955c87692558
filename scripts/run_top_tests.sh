#!/usr/bin/env bash
# Build the two-adapter testbench per build and run the test list.
# A test named in the known-issues list is run and reported but does not fail the run.
set -uo pipefail
build_root=$1
list=$2
known=$3
jobs=$(( $(nproc) > 4 ? 4 : $(nproc) ))
[ -f "$list" ] || { echo "FAIL: $list is missing"; exit 1; }
[ -f dv/dv.f ] || { echo "FAIL: dv/dv.f is missing"; exit 1; }
fail=0
builds=$(awk '!/^#/ && NF {print $3}' "$list" | sort -u)
[ -n "$builds" ] || { echo "FAIL: $list names no test"; exit 1; }
for build in $builds; do
  dir=$build_root/top-$build
  defs=""
  [ "$build" = small ] && defs="+define+LFA_SMALL"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -O2 -j "$jobs" $defs \
      --x-assign unique --x-initial unique -Mdir "$dir/obj" -o Vtb \
      -f rtl/lfa.f -f rtl/macros.f -f dv/dv.f > "$dir/build.log" 2>&1; then
    tail -20 "$dir/build.log"
    echo "FAIL top $build: build error"
    fail=1
  fi
done
while read -r name seed build limit; do
  case "$name" in ''|\#*) continue ;; esac
  exe=$build_root/top-$build/obj/Vtb
  log=$build_root/top-$build/$name-$seed.log
  if [ ! -x "$exe" ]; then
    echo "FAIL $name $build seed $seed: no executable"
    fail=1
    continue
  fi
  timeout "$limit" "$exe" +test="$name" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" > "$log" 2>&1
  rc=$?
  listed=$(awk -v n="$name" '$1 == n' "$known" 2>/dev/null)
  if [ $rc -eq 0 ] && tail -5 "$log" | grep -q "TEST PASSED"; then
    if [ -n "$listed" ]; then
      echo "PASS $name $build seed $seed (listed as a known issue, now passes)"
    else
      echo "PASS $name $build seed $seed"
    fi
  elif [ -n "$listed" ]; then
    echo "KNOWN $name $build seed $seed (exit $rc): known issue, see $known"
  else
    tail -8 "$log"
    echo "FAIL $name $build seed $seed (exit $rc)"
    fail=1
  fi
done < "$list"
exit $fail
