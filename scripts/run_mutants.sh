#!/usr/bin/env bash
# Deliberate test bugs of the mutant table, each built and run in its own copy of the tree
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
table=$1
waivers=$2
proof_dir=$(cd "$(dirname "$1")" && pwd)
build_root=$(mkdir -p "$3" && cd "$3" && pwd)
shift 3
units=" $* "
cores=${LFA_JOBS:-$(nproc)}
source "$LFA_ROOT/scripts/lfa_build.sh"

command -v verilator > /dev/null || { echo "FAIL: verilator is not installed"; exit 1; }

# Judging test as unit:<tb>:<seed>:<build> or top:<test>:<seed>:<build>. A top-level test
# gets its time limit from the test list, a unit testbench that of the unit runner.
run_copy() {
  local dir=$1 test=$2 log=$1/${3:-run.log}
  local kind_of name seed build limit
  IFS=: read -r kind_of name seed build <<< "$test"
  limit=$(awk -v n="$name" -v s="$seed" -v b="$build" '$1 == n && $2 == s && $3 == b {print $4}' \
    "$LFA_ROOT"/dv/tests.list)
  { time (cd "$dir" && run_limited "${limit:-600}" ./obj/Vtb +test="$name" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+coverage+file+/dev/null > "$log" 2>&1); } \
    2> "$log.time"
  local rc=$?
  if [ ! -s "$log" ]; then
    echo norun
  elif [ $rc -eq 124 ] || [ $rc -eq 152 ]; then
    echo timeout
  elif [ $rc -eq 0 ] && tail -20 "$log" | grep -q "TEST PASSED"; then
    echo passed
  else
    echo failed
  fi
}

# Reference copy of each judging testbench, unmutated: the build folder of make test, which
# is built again when its copy of the tree or of the build function differs from the tree
reference_dir() {
  local kind_of name seed build
  IFS=: read -r kind_of name seed build <<< "$1"
  if [ "$kind_of" = unit ]; then
    echo "$build_root/unit-$name-$build"
  else
    echo "$build_root/top-$build"
  fi
}

reference_build() {
  local test=$1 dir kind_of name seed build
  dir=$(reference_dir "$test")
  IFS=: read -r kind_of name seed build <<< "$test"
  if [ -x "$dir/obj/Vtb" ] && tree_current "$dir"; then
    echo "reference build $(basename "$dir"): the build of make test is up to date"
    return 0
  fi
  copy_tree "$dir"
  if ! build_tree "$dir" "$kind_of" "$name" "$build"; then
    echo "FAIL reference build for $test: build error (see $dir/build.log)"
    return 1
  fi
  echo "reference build $(basename "$dir"): $(cpu_of "$dir/build.time") s CPU"
}

reference_run() {
  local test=$1 dir result
  dir=$(reference_dir "$test")
  rm -f "$dir/passed-${test//:/-}"
  if [ ! -x "$dir/obj/Vtb" ]; then
    echo "FAIL reference $test: no executable"
    return 1
  fi
  # The run of make test on this build, where it passed, stands for the reference run
  local kind_of name seed build log
  IFS=: read -r kind_of name seed build <<< "$test"
  if [ "$kind_of" = unit ]; then log=$dir/seed$seed.log; else log=$dir/$name-$seed.log; fi
  if [ "$log" -nt "$dir/obj/Vtb" ] && tail -20 "$log" | grep -q "TEST PASSED"; then
    touch "$dir/passed-${test//:/-}"
    echo "reference $test: passed in make test, $(cpu_of "$log.time") s CPU"
    return 0
  fi
  result=$(run_copy "$dir" "$test" "run-${test//:/-}.log")
  if [ "$result" != passed ]; then
    echo "FAIL reference $test: the test $result on the unmutated tree, so its rows cannot be judged"
    return 1
  fi
  touch "$dir/passed-${test//:/-}"
  echo "reference $test: passed, $(cpu_of "$dir/run-${test//:/-}.log.time") s CPU"
}

run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 kind=$5 old=$6 new=$7 test=$8
  local dir=$build_root/mutants/$id start=$SECONDS
  if [ ! -f "$(reference_dir "$test")/passed-${test//:/-}" ]; then
    echo "FAIL $id ($unit): no passing reference run of $test"
    return 1
  fi

  # The drawn line must still read as in the table
  local current
  current=$(sed -n "${line}p" "$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    local moved
    moved=$(grep -nF -- "$old" "$file" | cut -d: -f1 | tr '\n' ' ')
    echo "FAIL $id: $file:$line no longer reads as in the table (the text is now on lines: ${moved:-none})"
    return 1
  fi

  copy_tree "$dir"
  python3 -c '
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
' "$dir/$file" "$line" "$new"
  if cmp -s "$file" "$dir/$file"; then
    echo "FAIL $id: the fault leaves $file unchanged"
    return 1
  fi

  local kind_of name seed build
  IFS=: read -r kind_of name seed build <<< "$test"
  if ! build_tree "$dir" "$kind_of" "$name" "$build" "$(reference_dir "$test")"; then
    echo "FAIL $id ($unit): build error, which is no kill (see $dir/build.log)"
    return 1
  fi
  # Killed only by a failing check or the cycle watchdog of the test
  local result verdict
  result=$(run_copy "$dir" "$test")
  case $result in
    failed) verdict=KILLED ;;
    timeout) verdict="SURVIVED (time limit reached, no kill)" ;;
    norun)
      echo "FAIL $id ($unit): the judging test wrote no log, which is no kill (see $dir)"
      return 1
      ;;
    *) verdict=SURVIVED ;;
  esac

  # A survivor with an equivalence proof next to the table is settled by that proof
  local proof=$proof_dir/$id.eqy
  if [ "$verdict" = SURVIVED ] && [ -f "$proof" ]; then
    sed -e "s|@GOLD@|$LFA_ROOT|g" -e "s|@GATE@|$dir|g" "$proof" > "$dir/proof.eqy"
    if (cd "$dir" && TMPDIR=/tmp eqy -f -j 2 -d proof proof.eqy) > "$dir/proof.log" 2>&1 &&
      grep -q "DONE (PASS" "$dir/proof.log"; then
      verdict="SURVIVED, proved equivalent by $proof"
    else
      verdict="SURVIVED, and the proof in $proof did not pass (see $dir/proof.log)"
    fi
  fi

  local status=0
  if [ "$verdict" != KILLED ] && [[ "$verdict" != *"proved equivalent"* ]]; then
    local reason
    reason=$(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$waivers")
    if [ -n "$reason" ]; then
      verdict="$verdict, waived: $reason"
    else
      status=1
    fi
  fi
  echo "$id $unit $kind $test: $verdict ($((SECONDS - start)) s, CPU $(cpu_of "$dir/build.time") s" \
    "to build and $(cpu_of "$dir/run.log.time") s to run)"
  rm -rf "$dir/obj"
  return $status
}
export -f copy_tree build_tree cpu_of reuse_objects tree_current run_limited run_copy reference_dir reference_build reference_run run_mutant
export build_root waivers proof_dir TIMEFORMAT

# Rows of the requested units, top-level ones first because they build longest
[ -f "$table" ] || { echo "FAIL: $table is missing"; exit 1; }
[ -f "$waivers" ] || { echo "FAIL: $waivers is missing"; exit 1; }
rows=$(awk -F'\t' -v u="$units" '/^M/ && index(u, " " $2 " ")' "$table" | sort -t$'\t' -k8,8 -k1,1)
[ -n "$rows" ] || { echo "FAIL: no mutant in the table for units:$units"; exit 1; }
for unit in $units; do
  awk -F'\t' -v u="$unit" '/^M/ && $2 == u {found = 1} END {exit !found}' "$table" ||
    { echo "FAIL: no mutant in the table for unit $unit"; exit 1; }
done
waived=$(grep -c '^M' "$waivers")
[ "$waived" -le 2 ] || { echo "FAIL: more than two waivers"; exit 1; }

# A mutant build mostly verilates, links and runs on one core, so one runs per core
mkdir -p "$build_root/mutants"
status=0
tests=$(printf '%s\n' "$rows" | cut -f8 | sort -u)
for test in $tests; do
  echo "$(reference_dir "$test") $test"
done | sort -u -k1,1 | cut -d' ' -f2 |
  xargs -P "$((cores / 2 > 0 ? cores / 2 : 1))" -I{} bash -c 'reference_build "$1"' _ {} || status=1
printf '%s\n' "$tests" | xargs -P "$cores" -I{} bash -c 'reference_run "$1"' _ {} || status=1
printf '%s\n' "$rows" | tr '\t' '\037' |
  xargs -P "$cores" -d '\n' -I{} \
    bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<< "$1"; run_mutant "${f[@]}"' _ {} || status=1
exit $status
