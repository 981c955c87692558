#!/usr/bin/env bash
# Flop bits per clock net of one build, from Yosys on the elaborated design
export LFA_ROOT=${LFA_ROOT:-$PWD}
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"
defs=""
[ "$build" = small ] && defs="-D LFA_SMALL"
macros="fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46"
blackboxes=$(for m in $macros; do printf -- "--blackboxed-module %s " "$m"; done)
files=$(sed -e "s|\${LFA_ROOT}|$LFA_ROOT|g" -e '/^+incdir/d' rtl/lfa.f rtl/macros.f | tr '\n' ' ')
cat > "$out/flops.ys" <<YS
read_slang $defs -D SYNTHESIS -I $LFA_ROOT/rtl/include $files --top lfa_top $blackboxes
hierarchy -check -top lfa_top
proc
memory -nomap
memory_map
opt_clean
write_json $out/flops.json
YS
export TMPDIR=/tmp
if ! ${YOSYS:-yosys} -q -l "$out/flops.log" "$out/flops.ys" > /dev/null 2>&1; then
  grep -E "ERROR" "$out/flops.log" | head -20
  echo "power: yosys failed on the $build build (log in $out/flops.log)"
  exit 1
fi
