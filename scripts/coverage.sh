#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL from the data files that the runs of make test left
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -uo pipefail
build_root=$1
shift
units="$*"
list=${COVERAGE_LIST:-dv/tests.list}
known=dv/known_issues.list
misses=dv/cover_misses.list
cov_root=$build_root/coverage
target=90
source "$LFA_ROOT/scripts/lfa_build.sh"
source "$LFA_ROOT/scripts/known_issues.sh"
command -v verilator_coverage > /dev/null || { echo "FAIL: verilator_coverage is not installed"; exit 1; }
for file in "$list" "$known" "$misses"; do
  [ -f "$file" ] || { echo "FAIL: $file is missing"; exit 1; }
done
known_lines "$known" > /dev/null || exit 1
status=0

# Every run that make test makes: build folder, data file, and whether a failure is a known issue
runs() {
  local entry unit build builds seed
  for entry in $units; do
    unit=${entry%%:*}
    builds="large small"
    [ "${entry#*:}" != "$entry" ] && builds=${entry#*:}
    for build in $builds; do
      for seed in ${UNIT_SEEDS:-1 2}; do
        echo "unit-$unit-$build seed$seed.log.dat $build unit:$unit:$seed -"
      done
    done
  done
  awk '!/^#/ && NF {print $1, $2, $3}' "$list" | while read -r name seed build; do
    echo "top-$build $name-$seed.log.dat ${build%4} top:$name:$seed:$build $name $build $seed"
  done
}

# Data counts only from a build of the present tree, written after that build
current_data() {
  local dir=$build_root/$1 file=$build_root/$1/$2
  [ -x "$dir/obj/Vtb" ] && [ -f "$file" ] && [ "$file" -nt "$dir/obj/Vtb" ] && tree_current "$dir"
}

found=0
while read -r dir file _; do
  current_data "$dir" "$file" && found=$((found + 1))
done < <(runs)
if [ $found -eq 0 ]; then
  echo "coverage: no data from a run of the present tree, so the tests run first"
  mkdir -p "$build_root"
  scripts/run_unit_tests.sh "$build_root" $units > "$build_root/coverage-unit.out" 2>&1 & unit=$!
  scripts/run_top_tests.sh "$build_root" "$list" "$known" || status=1
  wait $unit || status=1
  cat "$build_root/coverage-unit.out"
fi

# A run that left no data fails, unless its test, build and seed are a known issue, which
# run_top_tests.sh has matched to its failure (Verilator writes the data only at a normal finish)
rm -rf "$cov_root"
mkdir -p "$cov_root"
declare -A data
while read -r dir file build run name; do
  if current_data "$dir" "$file"; then
    data[$build]="${data[$build]:-} $build_root/$dir/$file"
  elif [ "$name" != - ] && known_lines "$known" |
    awk -F '\t' -v k="$name" '$1 " " $2 " " $3 == k {found = 1} END {exit !found}'; then
    echo "KNOWN: no coverage data from $run, listed in $known"
  else
    echo "FAIL: no coverage data from $run of the present tree"
    status=1
  fi
done < <(runs)

# Lines from the lcov export, branches and cover points from the data file: every point that
# is not a plain block (if, else, elsif, case item and both arms of a conditional), and every
# cover property (type user). A point counts once per file, line and column, summed over
# instances. A line of either file that does not parse fails the target.
points() {
  awk -F'[:,]' '
    $1 == "SF" { file = $2; sub(/^.*\/rtl\//, "rtl/", file); next }
    $1 == "DA" { if (NF < 3) { print "unparsed " FILENAME ": " $0; bad = 1; next }
                 if (file ~ /^rtl\//) print "line", file, $2, ($3 > 0); next }
    $1 ~ /^(TN|FN|FNDA|FNF|FNH|BRDA|BRF|BRH|LF|LH)$/ { next }
    $0 == "end_of_record" { next }
    { print "unparsed " FILENAME ": " $0; bad = 1 }
    END { exit bad }
  ' "$1.info" || return 1
  awk '
    NR == 1 && /^# SystemC::Coverage/ { next }
    !/^C \047.*\047 [0-9]+$/ { print "unparsed " FILENAME ": " $0; bad = 1; next }
    {
      text = $0
      count = text; sub(/.* /, "", count)
      sub(/^C \047/, "", text); sub(/\047 [0-9]+$/, "", text)
      n = split(text, parts, "\001")
      delete field
      for (i = 1; i <= n; i++) { split(parts[i], pair, "\002"); field[pair[1]] = pair[2] }
      file = field["f"]; sub(/^.*\/rtl\//, "rtl/", file)
      if (file !~ /^rtl\// || field["o"] == "") next
      if (field["t"] == "user") { cover[file ":" field["o"]] += count; next }
      if (field["o"] == "block" || (field["t"] != "line" && field["t"] != "branch")) next
      hits[file " " field["l"] ":" field["n"] ":" field["o"]] += count
    }
    END {
      for (k in hits) { split(k, w, " "); print "branch", w[1], w[2], (hits[k] > 0) }
      for (k in cover) print "cover", k, cover[k], (cover[k] > 0)
      exit bad
    }
  ' "$1.dat"
}

report() {
  awk -v key="$1" '
    $1 == "line" || $1 == "branch" {
      name = $2
      if (key == "unit") { split($2, dirs, "/"); name = dirs[2] }
      total[name, $1]++; hit[name, $1] += $4; names[name] = 1
    }
    END {
      for (name in names) {
        if (!total[name, "line"] || !total[name, "branch"]) printf "%-32s no line or branch point\n", name
        else printf "%-32s lines %5.1f%% (%5d of %5d), branches %5.1f%% (%5d of %5d)\n", name,
          100 * hit[name, "line"] / total[name, "line"], hit[name, "line"], total[name, "line"],
          100 * hit[name, "branch"] / total[name, "branch"], hit[name, "branch"], total[name, "branch"]
      }
    }' "$2" | sort
}

for build in large small; do
  set -- ${data[$build]:-}
  if [ $# -eq 0 ]; then
    echo "FAIL: no coverage data from the $build build"
    status=1
    continue
  fi
  merged=$cov_root/$build
  verilator_coverage --write "$merged.dat" "$@" > /dev/null || { echo "FAIL: merge of the $build build"; exit 1; }
  verilator_coverage --write-info "$merged.info" "$merged.dat" > /dev/null ||
    { echo "FAIL: lcov export of the $build build"; exit 1; }
  points "$merged" > "$merged.points" || { grep '^unparsed' "$merged.points" | head; status=1; }
  grep -v '^unparsed' "$merged.points" > "$merged.tmp" && mv "$merged.tmp" "$merged.points"
  awk '$1 != "cover" && !$4 {print $2 ":" $3, $1}' "$merged.points" | sort -V > "$cov_root/$build-uncovered.txt"
  report file "$merged.points" > "$cov_root/$build-per-file.txt"
  report unit "$merged.points" > "$cov_root/$build-per-unit.txt"
  echo "coverage, $build build:"
  sed 's/^/  /' "$cov_root/$build-per-unit.txt"
  for unit in seg ibuf icred ltx lrx rob egrant pwr_csr; do
    grep -q "^$unit " "$cov_root/$build-per-unit.txt" ||
      { echo "FAIL: no coverage points in rtl/$unit in the $build build"; status=1; }
  done
  awk -v target="$target" -v build="$build" '
    $1 == "line" || $1 == "branch" { all[$1]++; all_hit[$1] += $4 }
    END {
      if (!all["line"] || !all["branch"]) { print "FAIL: no RTL line or branch point in the " build " build"; exit 1 }
      lines = 100 * all_hit["line"] / all["line"]; branches = 100 * all_hit["branch"] / all["branch"]
      printf "coverage: %s build, lines %.1f%% (%d of %d), branches %.1f%% (%d of %d), target %d%% each\n",
        build, lines, all_hit["line"], all["line"], branches, all_hit["branch"], all["branch"], target
      if (lines < target || branches < target) { print "FAIL: the " build " build is below the target"; exit 1 }
    }' "$merged.points" || status=1
done

# Cover points of the RTL (LFA_COVER): each must be hit in some run, or be excluded in the list
# with the reason it cannot be reached
awk '$1 == "cover" {hits[$2] += $3} END {for (point in hits) print point, hits[point]}' \
  "$cov_root"/*.points 2> /dev/null | sort > "$cov_root/cover-points.txt"
grep -rnoE 'LFA_COVER\([A-Za-z0-9_]+' rtl --include='*.sv' |
  sed -E 's/^([^:]+):[0-9]+:`?LFA_COVER\(/\1:/' | sort -u > "$cov_root/cover-sources.txt"
[ -s "$cov_root/cover-sources.txt" ] || { echo "FAIL: no LFA_COVER point found in rtl"; status=1; }
hit=0
while read -r point; do
  count=$(awk -v p="$point" '$1 == p {print $2}' "$cov_root/cover-points.txt")
  reason=$(awk -v p="$point" '$1 == p {$1 = ""; print substr($0, 2)}' "$misses")
  if [ -z "$count" ]; then
    echo "FAIL: cover point $point has no coverage data"
    status=1
  elif [ "$count" -gt 0 ]; then
    hit=$((hit + 1))
    [ -n "$reason" ] && echo "cover point $point is hit $count times and is still excluded in $misses"
  elif [ -n "$reason" ]; then
    echo "EXCLUDED: cover point $point cannot be reached: $reason"
  else
    echo "FAIL: cover point $point is never hit"
    status=1
  fi
done < "$cov_root/cover-sources.txt"
echo "coverage: $hit of $(wc -l < "$cov_root/cover-sources.txt") cover points hit"

echo "per file and uncovered points in $cov_root"
[ $status -eq 0 ] && echo "coverage: PASSED" || echo "coverage: FAILED"
exit $status
