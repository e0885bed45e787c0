#!/usr/bin/env bash
# Run one cocotb test module on the simulator or on Verilator.
# Usage: cocotb_sim.sh SIM TOP FILELIST TESTMODULE BUILDDIR [extra compile args...]
#   SIM        sim (the team simulator, poppy) or verilator
#   TOP        toplevel module
#   FILELIST   .f file, paths relative to the repository root
#   TESTMODULE python module (its folder is put on PYTHONPATH via TEST_DIR)
# Environment: TEST_DIR (folder of the test module), SEED (default 1),
#   RANDOM_INIT_MODULE (module started from a random state), BUILD_JOBS (C++ compile
#   jobs for Verilator, default all cores), VERILATOR_EXTRA (more Verilator build options,
#   such as coverage), BUILD_ONLY (1 to build the Verilator model and run nothing). Verilator
#   builds are shared under build/verilator by top and arguments, so each VERILATOR_EXTRA gets
#   a build of its own.
set -euo pipefail

sim=$1; top=$2; flist=$3; testmod=$4; build=$5; shift 5
root=$(cd "$(dirname "$0")/.." && pwd)
seed=${SEED:-1}
test_dir=${TEST_DIR:?TEST_DIR must name the folder of the test module}

py=$(python3 -c 'import sys; print(sys.executable)')
export PYGPI_PYTHON_BIN=$py
export COCOTB_TEST_MODULES=$testmod
export COCOTB_TOPLEVEL=$top
export COCOTB_RANDOM_SEED=$seed
export PYTHONPATH="$root/$test_dir:$root/dv:${PYTHONPATH:-}"
export GPI_USERS="$(cocotb-config --libpython);$("$py" -m cocotb_tools.config --pygpi-entry-point)"
mkdir -p "$build"
build=$(cd "$build" && pwd)
export COCOTB_RESULTS_FILE=$build/results.xml
rm -f "$COCOTB_RESULTS_FILE"

# List a file list and the files it names, following nested -f lines
list_files() {
  echo "$1"
  sed -e 's/#.*//' -e 's://.*::' -e '/^[[:space:]]*$/d' "$1" | while read -r word rest; do
    if [ "$word" = "-f" ]; then
      list_files "$rest"
    else
      echo "$word"
    fi
  done
}

cd "$root"
case $sim in
  sim|poppy)
    init_args=()
    if [ -n "${RANDOM_INIT_MODULE:-}" ]; then
      init_args=(--two-state="random:$seed" --two-state-module "$RANDOM_INIT_MODULE")
    fi
    echo "simulator: $top, $testmod, seed $seed"
    poppy sim -f "$flist" --top "$top" --timescale 1ns/1ps --seed "$seed" \
      "${init_args[@]}" "$@" \
      -vpi "$(cocotb-config --lib-name-path vpi icarus)" > "$build/sim.log" 2>&1 || true
    ;;
  verilator)
    libdir=$("$py" -m cocotb_tools.config --lib-dir)
    vcpp="$("$py" -m cocotb_tools.config --share)/lib/verilator/verilator.cpp"
    echo "verilator: $top, $testmod, seed $seed"
    # Share one build between runs of the same top and arguments. The first run builds under
    # a lock while the others wait, and a build older than any source file is redone.
    key=$(printf '%s\n' "$top" "$flist" "$@" "${VERILATOR_EXTRA:-}" | sha1sum | cut -c1-12)
    obj="$root/build/verilator/$top-$key"
    mkdir -p "$obj"
    (
      flock 9
      if [ ! -x "$obj/Vtop" ] || [ -n "$(find $(list_files "$flist") -newer "$obj/Vtop")" ]; then
        echo "verilator: building $top in $obj"
        verilator -cc --exe -Mdir "$obj" --top-module "$top" -f "$flist" "$@" \
          --timescale 1ns/1ps --vpi --public-flat-rw --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique ${VERILATOR_EXTRA:-} \
          --prefix Vtop -o Vtop -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
          "$vcpp" > "$obj/build.log" 2>&1
        # Compile through ccache where it is installed, so that the Verilator runtime, which
        # every model compiles again with the same options, is compiled once
        objcache=()
        if command -v ccache > /dev/null; then
          export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
          objcache=(OBJCACHE=ccache)
        fi
        make -s -C "$obj" -j "${BUILD_JOBS:-$(nproc)}" -f Vtop.mk "${objcache[@]}" >> "$obj/build.log" 2>&1
      fi
    ) 9> "$obj.lock"
    cp "$obj/build.log" "$build/build.log"
    if [ "${BUILD_ONLY:-0}" = 1 ]; then
      echo "verilator: $top built in $obj"
      exit 0
    fi
    # A coverage build writes its counts beside the run's log
    rm -f "$build/coverage.dat"
    "$obj/Vtop" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build/coverage.dat" > "$build/sim.log" 2>&1 || true
    ;;
  *)
    echo "unknown simulator $sim" >&2
    exit 2
    ;;
esac

# Judge the run from its results file, then from failed design assertions, which the
# simulator reports in its log without failing the cocotb test
status=0
python3 "$root/dv/check_results.py" "$COCOTB_RESULTS_FILE" "$build/sim.log" || status=1
if grep -q -E "ProcAssertFail|Assertion failed in" "$build/sim.log"; then
  echo "FAIL: design assertions failed:"
  grep -E -A1 "ProcAssertFail|Assertion failed in" "$build/sim.log" | head -n 10
  status=1
fi
exit $status
