#!/usr/bin/env bash
# Build and run one testbench: run_test.sh [--build-only] NAME BUILD_DIR SEED
set -euo pipefail
build_only=0
if [ "${1:-}" = --build-only ]; then
  build_only=1
  shift
fi
name=$1
out=$2
seed=${3:-1}
root=$(cd "$(dirname "$0")/.." && pwd)

# NumPy checks: dv/py/test_<name>.py, run as py_<name>
if [[ "$name" == py_* ]]; then
  [ "$build_only" -eq 0 ] || exit 0
  mkdir -p "$out"
  cd "$out"
  set +e
  timeout "${VB_TEST_TIMEOUT:-900}" python3 "$root/dv/py/test_${name#py_}.py" > "$out/py.log" 2>&1
  status=$?
  set -e
  tail -40 "$out/py.log"
  if [ "$status" -ne 0 ] || ! grep -q "^TEST PASSED" "$out/py.log"; then
    echo "FAILED: $name (exit $status)"
    exit 1
  fi
  exit 0
fi

dir=$root/dv/unit/$name
top=tb_$name
if [ ! -f "$dir/tb.f" ]; then
  dir=$root/dv/top
  top=tb_top
fi
mkdir -p "$out"
cd "$root"

# Vectors from NumPy, when the testbench has a generator
if [ "$build_only" -eq 0 ] && [ -f "$dir/gen.py" ]; then
  python3 "$dir/gen.py" "$out" "$seed" || exit 2
fi

extra=()
if [ "$dir" = "$root/dv/top" ]; then
  extra=(+test=$name)
fi

# Top-level tests share one build, made by whichever test gets the lock first. It takes every
# core, while the small unit builds run at lower priority so that they do not hold it up.
obj=$out/obj
jobs=4
priority=5
if [ "$dir" = "$root/dv/top" ]; then
  obj=$(dirname "$out")/tb_top_build
  jobs=${VB_BUILD_JOBS:-$(nproc)}
  priority=0
fi
mkdir -p "$obj"

# VB_COVERAGE=1 adds line, branch and cover-property counts and writes coverage.dat into the
# run folder
cover_build=()
cover_run=()
if [ "${VB_COVERAGE:-0}" = 1 ]; then
  cover_build=(--coverage-line --coverage-user)
  cover_run=(+verilator+coverage+file+"$out/coverage.dat")
fi

# Every file and include folder that tb.f names counts for freshness, because some testbenches
# share a source with another one (gisync2 and gisync_echo use dv/unit/gisync/tb_gisync.sv)
sources=("$root/rtl" "$dir" "$root/dv/env" "$root/dv/model")
for entry in $(sed 's#//.*##' "$dir/tb.f"); do
  case $entry in
    +incdir+*) sources+=("$root/${entry#+incdir+}") ;;
    [-+]*) ;;
    *) sources+=("$root/$entry") ;;
  esac
done

# The model is compiled at -O1, which takes about half the time of Verilator's -Os on the
# top-level testbench and runs faster. With ccache the Verilator runtime and unchanged model
# files are compiled once per cache, not once per testbench or planted fault. Verilator writes
# its headers and precompiled header just before compiling, so ccache must be told to accept
# fresh include files and the precompiled header.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

(
  flock 9
  flags="${cover_build[*]}"
  if [ -f "$obj/stamp" ] && [ "$(cat "$obj/stamp")" = "$flags" ] \
    && newer=$(find "${sources[@]}" -newer "$obj/stamp" -type f) && [ -z "$newer" ]; then
    exit 0
  fi
  rm -f "$obj/stamp"
  nice -n "$priority" verilator --binary --timing --assert -j "$jobs" \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O2 "${cover_build[@]}" \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
    --Mdir "$obj" -o sim --top-module "$top" -f "$dir/tb.f" > "$obj/build.log" 2>&1 || exit 2
  echo "$flags" > "$obj/stamp"
) 9> "$obj.lock" || {
  tail -50 "$obj/build.log"
  echo "BUILD FAILED: $name"
  exit 2
}
[ "$build_only" -eq 0 ] || exit 0

# Exit 1 is a failed check, 2 a failed build, 3 a wall-clock time-out
cd "$out"
rm -f "$out/coverage.dat"
set +e
timeout "${VB_TEST_TIMEOUT:-900}" "$obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +seed="$seed" +out="$out" "${extra[@]}" "${cover_run[@]}" > "$out/sim.log" 2>&1
status=$?
set -e
tail -40 "$out/sim.log"
if [ "$status" -eq 124 ]; then
  echo "TIMED OUT: $name"
  exit 3
fi
if [ "$status" -ne 0 ]; then
  echo "SIM FAILED: $name (exit $status)"
  exit 1
fi
if ! grep -q "^TEST PASSED" "$out/sim.log"; then
  echo "NO PASS LINE: $name"
  exit 1
fi

if [ -f "$dir/check.py" ]; then
  python3 "$dir/check.py" "$out" "$seed" || exit 1
fi
