#!/usr/bin/env bash
# Build the testbench per build (two or four adapters) and run the test list in parallel.
# A run listed in the known-issues list passes the runner only when it fails with its listed lines.
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
build_root=$1
list=$2
known=$3
cores=${LFA_JOBS:-$(nproc)}
source "$LFA_ROOT/scripts/lfa_build.sh"
source "$LFA_ROOT/scripts/known_issues.sh"
[ -f "$list" ] || { echo "FAIL: $list is missing"; exit 1; }
[ -f dv/dv.f ] || { echo "FAIL: dv/dv.f is missing"; exit 1; }
builds=$(awk '!/^#/ && NF {print $3}' "$list" | sort -u)
[ -n "$builds" ] || { echo "FAIL: $list names no test"; exit 1; }
[ -f "$known" ] || { echo "FAIL: $known is missing"; exit 1; }
known_lines "$known" > /dev/null || exit 1
notes=$(mktemp)
trap 'rm -f "$notes"' EXIT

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
  local run="$name $build seed $seed" cpu listed seen line unlisted="" unseen=""
  cpu="$(cpu_of "$log.time") s CPU"
  listed=$(known_lines "$known" | awk -F '\t' -v n="$name" -v b="$build" -v s="$seed" \
    '$1 == n && $2 == b && $3 == s {print $4}')
  if [ $rc -eq 0 ] && tail -20 "$log" | grep -q "TEST PASSED"; then
    echo "PASS $run, $cpu"
    [ -z "$listed" ] || echo "$run passes and is still listed in $known" >> "$notes"
    return 0
  fi
  seen=$(failure_lines "$log")
  if [ -n "$listed" ] && [ $rc -ne 0 ] && [ $rc -ne 124 ] && [ $rc -ne 152 ] && [ -n "$seen" ]; then
    while IFS= read -r line; do
      grep -qxF -- "$line" <<< "$listed" || unlisted="$unlisted  $line"$'\n'
    done <<< "$seen"
    while IFS= read -r line; do
      grep -qxF -- "$line" <<< "$seen" || unseen="$unseen  $line"$'\n'
    done <<< "$listed"
    if [ -z "$unlisted" ]; then
      echo "KNOWN $run (exit $rc), $cpu: $(head -1 <<< "$seen")"
      [ -z "$unseen" ] || printf '%s no longer prints these listed lines:\n%s' "$run" "$unseen" >> "$notes"
      return 0
    fi
  fi
  tail -8 "$log"
  if [ -n "$listed" ]; then
    echo "listed in $known, but not with this failure:"
    if [ -n "$unlisted" ]; then printf '%s' "$unlisted"; else echo "  ${seen:-no failure line}"; fi
  fi
  echo "FAIL $run (exit $rc), $cpu"
  return 1
}
export -f build_one run_one copy_tree build_tree cpu_of reuse_objects tree_current run_limited \
  known_lines failure_lines
export build_root known notes TIMEFORMAT

# Longest time limit first, so that the long tests do not finish last on their own
echo "$builds" | xargs -P $((cores / 2 > 0 ? cores / 2 : 1)) -L 1 bash -c 'build_one "$0"'
awk '!/^#/ && NF {print $1, $2, $3, $4}' "$list" | sort -s -k4,4nr |
  xargs -P "$cores" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"'
status=$?

# Listed runs that now pass, or no longer print a listed line, are reported so that their lines
# leave the list. They do not fail the runner.
if [ -s "$notes" ]; then
  echo "Known issues to update in $known:"
  sed 's/^/  /' "$notes"
fi
exit $status
