#!/usr/bin/env bash
# Yosys elaboration check of one build: no latch, no loop, no undriven or multiply
# driven net. The clock-gate wrapper holds the only intended latch, so it is
# read as a black box here and any latch fails.
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"
defs=""
[ "$build" = small ] && defs="-D LFA_SMALL"
macros="fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46"
blackboxes=$(for m in $macros lfa_clk_gate; do printf -- "--blackboxed-module %s " "$m"; done)
files=$(sed -e "s|\${LFA_ROOT}|$LFA_ROOT|g" -e '/^+incdir/d' rtl/lfa.f rtl/macros.f | tr '\n' ' ')
cat > "$out/elab.ys" <<YS
read_slang $defs -I $LFA_ROOT/rtl/include $files --top lfa_top $blackboxes
hierarchy -check -top lfa_top
proc
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u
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
