#!/usr/bin/env bash
# Apply each mutant of the given units to a copy of the tree and run its test.
# A mutant is killed only when its test fails on its own checks or cycle watchdog;
# a build error or a wall-clock time-out is no kill.
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
table=$1
waivers=$2
build_root=$3
shift 3
units=" $* "
cores=${LFA_JOBS:-$(nproc)}

run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 kind=$5 old=$6 new=$7 test=$8
  local dir=$build_root/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv scripts "$dir/"
  local current
  current=$(sed -n "${line}p" "$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "FAIL $id: $file:$line no longer reads as in the table"
    return 1
  fi
  python3 -c '
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
' "$dir/$file" "$line" "$new"
  local kind_of name seed build
  IFS=: read -r kind_of name seed build <<< "$test"
  local defs="" srcs="" top="" extra=""
  [ "${build:-large}" = small ] && defs="+define+LFA_SMALL"
  if [ "$kind_of" = unit ]; then
    srcs=$(ls "$dir"/dv/unit/"$name"/*.sv)
    top="--top-module tb_lfa_$name"
  else
    extra="-f $dir/dv/dv.f"
  fi
  if ! (cd "$dir" && LFA_ROOT=$PWD verilator --binary --timing --assert -Wno-fatal -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" -j 2 \
        $defs --x-assign unique --x-initial unique -Mdir obj -o Vtb \
        -f rtl/lfa.f -f rtl/macros.f $extra $srcs $top) > "$dir/build.log" 2>&1; then
    echo "FAIL $id ($unit): build error, which is no kill"
    return 1
  fi
  (cd "$dir" && timeout 600 ./obj/Vtb +test="$name" +seed="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed") > "$dir/run.log" 2>&1
  local rc=$? verdict
  if [ $rc -eq 124 ]; then
    verdict="SURVIVED (wall-clock time-out, no kill)"
  elif [ $rc -ne 0 ] || ! tail -20 "$dir/run.log" | grep -q "TEST PASSED"; then
    verdict="KILLED"
  else
    verdict="SURVIVED"
  fi
  local status=0
  if [ "$verdict" != KILLED ]; then
    local reason
    reason=$(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$waivers" 2>/dev/null)
    if [ -n "$reason" ]; then
      verdict="$verdict, waived: $reason"
    else
      status=1
    fi
  fi
  echo "$id $unit $kind $test: $verdict"
  return $status
}
export -f run_mutant
export build_root waivers

rows=$(awk -F'\t' -v u="$units" 'NR > 1 && index(u, " " $2 " ")' "$table")
[ -n "$rows" ] || { echo "FAIL: no mutant in the table for units:$units"; exit 1; }
waived=$(grep -vc '^#' "$waivers" 2>/dev/null || true)
[ "${waived:-0}" -le 2 ] || { echo "FAIL: more than two waivers"; exit 1; }
printf '%s\n' "$rows" | tr '\t' '\037' |
  xargs -P $(( cores / 2 > 0 ? cores / 2 : 1 )) -d '\n' -I{} \
    bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<< "$1"; run_mutant "${f[@]}"' _ {}
