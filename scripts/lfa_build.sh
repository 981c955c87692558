# Verilator build of a testbench in its own copy of the tree, sourced by the test and mutant runners

# Compiler cache shared by every build under the build folder, used when ccache is installed.
# Each copy is built with paths relative to itself and with the same flags.
export CCACHE_DIR=${CCACHE_DIR:-$build_root/ccache}
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
TIMEFORMAT='%U %S %R'

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$LFA_ROOT"/rtl "$LFA_ROOT"/dv "$LFA_ROOT"/sw "$LFA_ROOT"/formal "$LFA_ROOT"/scripts/lfa_build.sh \
    "$LFA_ROOT"/scripts/lfa_coverage.vlt "$1"/
}

# True when the copy in DIR holds the present sources and build function. The test lists and
# the proof scripts are no input of a build, so a change to them keeps the build current.
tree_current() {
  diff -rq "$LFA_ROOT"/rtl "$1"/rtl > /dev/null 2>&1 &&
    diff -rq -x '*.list' "$LFA_ROOT"/dv "$1"/dv > /dev/null 2>&1 &&
    diff -rq "$LFA_ROOT"/sw "$1"/sw > /dev/null 2>&1 &&
    diff -rq -x '*.sby' -x '*.mk' -x '*.py' "$LFA_ROOT"/formal "$1"/formal > /dev/null 2>&1 &&
    cmp -s "$LFA_ROOT"/scripts/lfa_build.sh "$1"/lfa_build.sh &&
    cmp -s "$LFA_ROOT"/scripts/lfa_coverage.vlt "$1"/lfa_coverage.vlt
}

# Keep the object files of a reference build wherever Verilator wrote the same C++ text, so
# that make recompiles only the files that a change touched. Verilator rewrites every output
# file, so each identical one gets back the time stamp of its reference copy.
reuse_objects() {
  local obj=$1 ref=$2 file name
  for file in "$obj"/*; do
    name=${file##*/}
    [ -f "$ref/$name" ] && cmp -s "$file" "$ref/$name" && touch -r "$ref/$name" "$file"
  done
  for file in "$ref"/*.o "$ref"/*.d "$ref"/*.gch "$ref"/*.a "$ref"/Vtb; do
    [ -e "$file" ] && [ ! -e "$obj/${file##*/}" ] && cp -p "$file" "$obj"/
  done
  return 0
}

# build_tree DIR unit|top NAME BUILD [REFERENCE], for a unit testbench or a top-level build
# (large, small, large4, small4); the log is DIR/build.log and the CPU time DIR/build.time.
# With REFERENCE, a build folder of the same testbench, its objects are reused where they fit.
build_tree() {
  local dir=$1 kind=$2 name=$3 build=$4 reference=${5:-} defs="" cflags="" sources opt="" objcache=""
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
  [ -n "$reference" ] && reference=$(cd "$reference" && pwd)

  # Line, branch and cover-property coverage of the RTL in every build, so that the runs of
  # make test leave the data that make coverage merges. LFA_COVERAGE=0 builds without it.
  [ "${LFA_COVERAGE:-1}" != 0 ] && opt="$opt --coverage-line --coverage-user lfa_coverage.vlt"

  # One C++ file per output split, ungrouped, so that a change recompiles only its own files.
  # DFG is off because it numbers its temporaries across the whole model and declares them in
  # the header that every file includes, so a fault that shifted them recompiled every file.
  # Verilation and the C++ build are two steps, so that reference objects can go in between.
  rm -rf "$dir/obj"
  { time (cd "$dir" && LFA_ROOT=. verilator --cc --exe --main --timing --assert -Wno-fatal $opt -j 2 \
    -fno-dfg --output-groups 0 ${cflags:+-CFLAGS "$cflags"} $defs --x-assign unique --x-initial unique \
    -Mdir obj -o Vtb -f rtl/lfa.f -f rtl/macros.f $sources > build.log 2>&1 &&
    { [ -z "$reference" ] || reuse_objects obj "$reference/obj"; } &&
    make -C obj -f "$(cd obj && ls V*.mk | grep -v '_classes.mk$')" -j "${LFA_BUILD_JOBS:-2}" $objcache \
      OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1 >> build.log 2>&1); } 2> "$dir/build.time"
}

# Run a simulation with a limit of LIMIT CPU seconds, and four times that in wall-clock time
# for a run that waits without spinning. The limit is on CPU time so that a loaded machine,
# or two cores shared by several runs, does not cut a run short. Over the limit the exit
# status is 124 (wall clock) or 152 (CPU).
run_limited() {
  local limit=$1
  shift
  timeout $((limit * 4)) bash -c 'ulimit -t "$0"; exec "$@"' "$limit" "$@"
}

# CPU seconds (user and system) of a time file written above
cpu_of() {
  awk '{printf "%.0f", $1 + $2}' "$1" 2> /dev/null
}
