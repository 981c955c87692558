#!/usr/bin/env bash
# Line and branch coverage of the RTL over the unit and top-level tests
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
cov_root=$1
shift
command -v verilator_coverage > /dev/null || { echo "FAIL: verilator_coverage is not installed"; exit 1; }

# Every build with --coverage-line, each run writing its own data file next to its log.
# A failing test still counts towards the figure, and its failure fails the target.
export LFA_COVERAGE=1
status=0
scripts/run_unit_tests.sh "$cov_root" "$@" || status=1
scripts/run_top_tests.sh "$cov_root" dv/tests.list dv/known_issues.list || status=1

mapfile -t data < <(find "$cov_root" -name '*.log.dat' | sort)
[ ${#data[@]} -gt 0 ] || { echo "FAIL: no coverage data was written"; exit 1; }
verilator_coverage --write "$cov_root/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$cov_root/merged.info" "$cov_root/merged.dat" || exit 1

# Per RTL file: lines hit of lines with a point, branches taken of branch points
awk -F'[:,]' '
  $1 == "SF" { file = $2; sub(/^.*\/rtl\//, "rtl/", file); next }
  file !~ /^rtl\// { next }
  $1 == "DA" { lines[file]++; if ($3 > 0) lines_hit[file]++ }
  $1 == "BRDA" { branches[file]++; if ($5 != "-" && $5 > 0) branches_hit[file]++ }
  END { for (f in lines) print f, lines_hit[f] + 0, lines[f], branches_hit[f] + 0, branches[f] + 0 }
' "$cov_root/merged.info" | sort > "$cov_root/per_file.txt"
awk '
  { printf "%-40s lines %5d of %5d, branches %5d of %5d\n", $1, $2, $3, $4, $5
    lines_hit += $2; lines += $3; branches_hit += $4; branches += $5 }
  END {
    if (lines == 0 || branches == 0) { print "FAIL: no RTL line or branch point in the data"; exit 1 }
    printf "coverage: lines %.1f%% (%d of %d), branches %.1f%% (%d of %d)\n",
      100 * lines_hit / lines, lines_hit, lines, 100 * branches_hit / branches, branches_hit, branches
  }' "$cov_root/per_file.txt" || status=1
exit $status
