#!/usr/bin/env bash
# Line and branch coverage of the RTL over the unit and top-level tests
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
cov_root=$1
shift
list=${COVERAGE_LIST:-dv/tests.list}
known=dv/known_issues.list
target=90
command -v verilator_coverage > /dev/null || { echo "FAIL: verilator_coverage is not installed"; exit 1; }
[ -f "$list" ] || { echo "FAIL: $list is missing"; exit 1; }

# Every build with --coverage-line, each run writing its own data file next to its log.
# A run that fails stops before Verilator writes its data, so its failure fails the target.
export LFA_COVERAGE=1
status=0
find "$cov_root" -name '*.log.dat' -delete 2> /dev/null
scripts/run_unit_tests.sh "$cov_root" "$@" || status=1
scripts/run_top_tests.sh "$cov_root" "$list" "$known" || status=1

# Every run must have left its data file. A known-issue test that fails leaves none and is
# reported, as make test reports it, without failing the target.
data=()
for unit in "$@"; do
  for build in large small; do
    for seed in ${UNIT_SEEDS:-1 2}; do
      file=$cov_root/unit-$unit-$build/seed$seed.log.dat
      if [ -f "$file" ]; then
        data+=("$file")
      else
        echo "FAIL: no coverage data from unit $unit $build seed $seed"
        status=1
      fi
    done
  done
done
while read -r name seed build _; do
  file=$cov_root/top-$build/$name-$seed.log.dat
  if [ -f "$file" ]; then
    data+=("$file")
  elif awk -v n="$name" '$1 == n {found = 1} END {exit !found}' "$known"; then
    echo "KNOWN: no coverage data from $name $build seed $seed, listed in $known"
  else
    echo "FAIL: no coverage data from $name $build seed $seed"
    status=1
  fi
done < <(awk '!/^#/ && NF' "$list")
[ ${#data[@]} -gt 0 ] || { echo "FAIL: no coverage data was written"; exit 1; }
verilator_coverage --write "$cov_root/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$cov_root/merged.info" "$cov_root/merged.dat" || exit 1
rm -rf "$cov_root/annotated"
verilator_coverage --annotate "$cov_root/annotated" --annotate-min 1 --annotate-points \
  "$cov_root/merged.dat" > /dev/null || exit 1

# Lines: the lcov lines of each RTL file, hit when their count is above zero.
# Branches: every point that is not a plain block (if, else, elsif, case item and both arms
# of a conditional), summed over instances and builds at its file, line and column.
awk -F'[:,]' '
  $1 == "SF" { file = $2; sub(/^.*\/rtl\//, "rtl/", file); next }
  file !~ /^rtl\// { next }
  $1 == "DA" { print "line", file, $2, ($3 > 0) }
' "$cov_root/merged.info" > "$cov_root/points.txt"
awk '
  /^C / {
    text = $0
    count = text; sub(/.* /, "", count)
    sub(/^C ./, "", text); sub(/. [0-9]+$/, "", text)
    n = split(text, parts, "\001")
    delete field
    for (i = 1; i <= n; i++) { split(parts[i], pair, "\002"); field[pair[1]] = pair[2] }
    file = field["f"]; sub(/^.*\/rtl\//, "rtl/", file)
    if (file !~ /^rtl\// || field["o"] == "block" || field["o"] == "") next
    if (field["t"] != "line" && field["t"] != "branch") next
    key = file " " field["l"] " " field["n"] " " field["o"]
    hits[key] += count
  }
  END { for (k in hits) { split(k, w, " "); print "branch", w[1], w[2] ":" w[3] ":" w[4], (hits[k] > 0) } }
' "$cov_root/merged.dat" >> "$cov_root/points.txt"
sort -k2,2 -k3,3V "$cov_root/points.txt" | awk '!$4 {print $2 ":" $3, $1}' > "$cov_root/uncovered.txt"

report() {
  awk -v target="$target" -v key="$1" '
    { name = $2
      if (key == "unit") { split($2, dirs, "/"); name = dirs[2] }
      total[name, $1]++; hit[name, $1] += $4; names[name] = 1; all[$1]++; all_hit[$1] += $4 }
    END {
      for (name in names) {
        if (!total[name, "line"] || !total[name, "branch"]) printf "%-32s no line or branch point\n", name
        else printf "%-32s lines %5.1f%% (%5d of %5d), branches %5.1f%% (%5d of %5d)\n", name,
          100 * hit[name, "line"] / total[name, "line"], hit[name, "line"], total[name, "line"],
          100 * hit[name, "branch"] / total[name, "branch"], hit[name, "branch"], total[name, "branch"]
      }
      if (!all["line"] || !all["branch"]) exit 1
    }' "$cov_root/points.txt" | sort
}
report file > "$cov_root/per_file.txt" || { echo "FAIL: no RTL line or branch point in the data"; exit 1; }
report unit > "$cov_root/per_unit.txt" || exit 1
cat "$cov_root/per_unit.txt"
echo "per file in $cov_root/per_file.txt, uncovered points in $cov_root/uncovered.txt"

# Every unit must have points
for unit in seg ibuf icred ltx lrx rob egrant pwr_csr; do
  grep -q "^$unit " "$cov_root/per_unit.txt" || { echo "FAIL: no coverage points in rtl/$unit"; status=1; }
done

awk -v target="$target" '
  { all[$1]++; all_hit[$1] += $4 }
  END {
    if (!all["line"] || !all["branch"]) { print "FAIL: no RTL line or branch point in the data"; exit 1 }
    lines = 100 * all_hit["line"] / all["line"]; branches = 100 * all_hit["branch"] / all["branch"]
    printf "coverage: lines %.1f%% (%d of %d), branches %.1f%% (%d of %d), target %d%% each\n",
      lines, all_hit["line"], all["line"], branches, all_hit["branch"], all["branch"], target
    if (lines < target || branches < target) { print "coverage: below the target"; exit 1 }
  }' "$cov_root/points.txt" || status=1
[ $status -eq 0 ] && echo "coverage: PASSED" || echo "coverage: FAILED"
exit $status
