# Verilator build of a testbench in its own copy of the tree, sourced by the test and mutant runners

# Compiler cache shared by every build under the build folder. Each copy is built with paths
# relative to itself and with the same flags, so a mutant copy or a second run of the tests
# compiles only the C++ files whose text changed.
export CCACHE_DIR=${CCACHE_DIR:-$build_root/ccache}
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
TIMEFORMAT='%U %S %R'

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$LFA_ROOT"/rtl "$LFA_ROOT"/dv "$LFA_ROOT"/sw "$LFA_ROOT"/formal "$LFA_ROOT"/scripts/lfa_build.sh \
    "$1"/
}

# build_tree DIR unit|top NAME BUILD, for a unit testbench or a top-level build
# (large, small, large4, small4); the log is DIR/build.log and the CPU time DIR/build.time
build_tree() {
  local dir=$1 kind=$2 name=$3 build=$4 defs="" cflags="" sources opt="" objcache=""
  case $build in
    large) ;;
    small) defs="+define+LFA_SMALL" ;;
    large4) defs="+define+LFA_TB_PORTS=4" ;;
    small4) defs="+define+LFA_SMALL +define+LFA_TB_PORTS=4" ;;
    *) echo "unknown build $build" > "$dir/build.log"; return 1 ;;
  esac
  if [ "$kind" = unit ]; then
    # C sources next to a unit testbench (DPI) are compiled with the register header
    cflags="-I../sw"
    [ "$build" = small ] && cflags="$cflags -DLFA_SMALL"
    sources="$(cd "$dir" && ls dv/unit/"$name"/*.sv && ls dv/unit/"$name"/*.c 2> /dev/null)"
    # A file list next to the testbench adds the formal checkers it binds
    sources="$sources $(cd "$dir" && ls dv/unit/"$name"/*.f 2> /dev/null | sed 's/^/-f /')"
    sources="$sources --top-module tb_lfa_$name"
    opt=-O2
  else
    sources="-f dv/dv.f"
  fi
  command -v ccache > /dev/null && objcache=OBJCACHE=ccache
  [ -n "${LFA_COVERAGE:-}" ] && opt="$opt --coverage-line"

  # One C++ file per output split, ungrouped, so that a change recompiles only its own files.
  # DFG is off because it numbers its temporaries across the whole model and declares them in
  # the header that every file includes, so a fault that shifted them recompiled every file.
  { time (cd "$dir" && LFA_ROOT=. verilator --binary --timing --assert -Wno-fatal $opt -j 2 \
    -fno-dfg --output-groups 0 -MAKEFLAGS "$objcache OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" \
    ${cflags:+-CFLAGS "$cflags"} $defs --x-assign unique --x-initial unique -Mdir obj -o Vtb \
    -f rtl/lfa.f -f rtl/macros.f $sources > build.log 2>&1); } 2> "$dir/build.time"
}

# CPU seconds (user and system) of a time file written above
cpu_of() {
  awk '{printf "%.0f", $1 + $2}' "$1" 2> /dev/null
}
