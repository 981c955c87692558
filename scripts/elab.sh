#!/usr/bin/env bash
# Yosys elaboration check of one build: no latch outside the clock gate, no loop,
# no undriven or multiply driven net
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"
defs=""
[ "$build" = small ] && defs="-D LFA_SMALL"
files=$(sed -e "s|\${LFA_ROOT}|$LFA_ROOT|g" -e '/^+incdir/d' rtl/lfa.f rtl/macros.f | tr '\n' ' ')
cat > "$out/elab.ys" <<YS
read_slang $defs -I $LFA_ROOT/rtl/include $files --top lfa_top
blackbox fakeram* fakeregfile*
hierarchy -check -top lfa_top
proc
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u lfa_clk_gate %d
stat
YS
export TMPDIR=/tmp
if ! ${YOSYS:-yosys} -q -l "$out/elab.log" "$out/elab.ys" > /dev/null 2>&1; then
  grep -E "Warning|ERROR|problem" "$out/elab.log" | head -40
  echo "elab: $build FAILED (log in $out/elab.log)"
  exit 1
fi
grep -q "wire bits" "$out/elab.log" || { echo "elab: $build gave no statistics"; exit 1; }
echo "elab: $build passed"
