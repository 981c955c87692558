#!/usr/bin/env bash
# Apply each mutant of the given units to a copy of the tree and run its test.
# A mutant is killed only when its test fails on its own checks or cycle watchdog;
# a build error or a wall-clock time-out is no kill.
set -uo pipefail
table=$1
waivers=$2
build_root=$3
shift 3
units=" $* "
jobs=$(( $(nproc) > 4 ? 4 : $(nproc) ))
fail=0
ran=0
while IFS=$'\t' read -r id unit file line kind old new test; do
  [ "$id" = id ] && continue
  case "$units" in *" $unit "*) ;; *) continue ;; esac
  ran=$((ran + 1))
  dir=$build_root/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv scripts "$dir/"
  current=$(sed -n "${line}p" "$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "FAIL $id: line $file:$line no longer reads as in the table"
    fail=1
    continue
  fi
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  IFS=: read -r kind_of name seed build <<< "$test"
  defs=""
  [ "${build:-large}" = small ] && defs="+define+LFA_SMALL"
  if [ "$kind_of" = unit ]; then
    srcs="$dir/dv/unit/$name/*.sv"
    top=tb_lfa_$name
    extra=""
  else
    srcs=""
    top=""
    extra="-f $dir/dv/dv.f"
  fi
  if ! (cd "$dir" && LFA_ROOT=$PWD verilator --binary --timing --assert -Wno-fatal -O2 -j "$jobs" \
        $defs --x-assign unique --x-initial unique -Mdir obj -o Vtb \
        -f rtl/lfa.f -f rtl/macros.f $extra $srcs ${top:+--top-module $top}) \
        > "$dir/build.log" 2>&1; then
    echo "FAIL $id ($unit): build error, which is no kill"
    fail=1
    continue
  fi
  (cd "$dir" && timeout 600 ./obj/Vtb +test="$name" +seed="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed") > "$dir/run.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    verdict="SURVIVED (wall-clock time-out, no kill)"
  elif [ $rc -ne 0 ] || ! tail -5 "$dir/run.log" | grep -q "TEST PASSED"; then
    verdict="KILLED"
  else
    verdict="SURVIVED"
  fi
  if [ "$verdict" != KILLED ]; then
    reason=$(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$waivers" 2>/dev/null)
    if [ -n "$reason" ]; then
      verdict="$verdict, waived: $reason"
    else
      fail=1
    fi
  fi
  echo "$id $unit $kind $test: $verdict"
done < "$table"
[ $ran -gt 0 ] || { echo "FAIL: no mutant ran for units:$units"; exit 1; }
waived=$(grep -vc '^#' "$waivers" 2>/dev/null || true)
[ "${waived:-0}" -le 2 ] || { echo "FAIL: more than two waivers"; fail=1; }
exit $fail
