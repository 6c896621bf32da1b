#!/usr/bin/env bash
# Run one top-level test: dv/tb/run.sh <test> [seed]
set -uo pipefail

test=${1:?usage: run.sh <test> [seed] | run.sh --build}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/tb
binary=$build/obj/Vbdn_tb_top

# A simulator built elsewhere (the netlist run) brings its own case folders
if [ -n "${TB_BINARY:-}" ]; then
  binary=$TB_BINARY
  build=${TB_CASES:?TB_CASES must name the case folder with TB_BINARY}
fi
out=$build/$test

fail() {
  echo "FAIL $test seed $seed: $*"
  exit 1
}

case_json=$root/dv/tests/cases/$test.json
[ "$test" = --build ] || [ -f "$case_json" ] || fail "no case description $case_json"
command -v ffmpeg >/dev/null || fail "ffmpeg is not installed, the test frames cannot be made"
command -v verilator >/dev/null || fail "verilator is not installed"

# One build for every test, from the shipped file lists
[ -z "${TB_BINARY:-}" ] || [ -x "$binary" ] || fail "no simulator $binary"
sources=()
while read -r file; do
  [ -n "$file" ] && sources+=("$root/$file")
done < <(cat "$root/rtl/bdn_fbc.f" "$root/rtl/bdn_fbc_check.f")
tb_sources=()
while read -r file; do
  tb_sources+=("$root/$file")
done <"$root/dv/tb/files.f"
# The stamp is taken when a build starts, so that a source edited during a
# build still triggers the next one
stamp=$build/obj/build.stamp
rebuild=0
[ -x "$binary" ] && [ -f "$stamp" ] || rebuild=1
for file in "${sources[@]}" "${tb_sources[@]}" "$root"/dv/tb/*.svh "$root"/rtl/*.f; do
  [ "$file" -nt "$stamp" ] && rebuild=1
done
[ -z "${TB_BINARY:-}" ] || rebuild=0
if [ $rebuild -eq 1 ]; then
  mkdir -p "$build/obj"
  touch "$stamp.next"
  # Small C++ files and functions, each compiled on its own, so that the C++
  # build spreads over every core. Verilator's grouping of the files left the
  # testbench classes, whose coroutines compile slowly, in one group that
  # took minutes after the others had ended. Under a jobserver Verilator's
  # make takes its slots from it and -j sets the Verilator threads only. The
  # model and the runtime are built at -O2, and the code that runs once at
  # start (the __Slow files, with the coverage point tables) at Verilator's
  # -Os.
  if ! TMPDIR=/tmp verilator --binary --timing --assert --timescale 1ps/1ps \
    --x-assign unique --x-initial unique -j "$(nproc)" \
    --output-split 4000 --output-split-cfuncs 500 --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" \
    --top-module bdn_tb_top -I"$root/dv/tb" -I"$root/rtl" \
    ${VERILATOR_COVERAGE_FLAGS:-} -Mdir "$build/obj" "${sources[@]}" "${tb_sources[@]}" >"$build/build.log" 2>&1; then
    grep -E "%(Error|Warning)" "$build/build.log" | head -20
    echo "FAIL $test seed $seed: build failed, see $build/build.log"
    exit 3
  fi
  mv "$stamp.next" "$stamp"
fi

# A build on its own, so that the tests that follow can run side by side
if [ "$test" = --build ]; then
  echo "PASS build"
  exit 0
fi

# Expected data from the model, then the run
rm -rf "$out"
mkdir -p "$out"
if ! python3 "$root/dv/scripts/make_case.py" "$case_json" "$out" --seed "$seed" >"$out/model.log" 2>&1; then
  tail -5 "$out/model.log"
  fail "model could not make the case, see $out/model.log"
fi

# Assertion failures are counted rather than fatal so that one run shows
# them all, and any of them fails the test below
"$binary" +test="$test" +seed="$seed" +case="$out" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+error+limit+200 ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$out/coverage.dat"} >"$out/sim.log" 2>&1
status=$?
assertions=$(grep -c "Assertion failed" "$out/sim.log")
grep -E "^\[tb\] (job|reads|read|write|dram|reference)" "$out/sim.log" | grep -v ERROR | tail -40
grep -E "ERROR|%Error" "$out/sim.log" | sort | uniq -c | sort -rn | head -20
if [ $status -ne 0 ] || ! grep -q "^PASS $test" "$out/sim.log"; then
  line=$(grep -E "^FAIL" "$out/sim.log" | tail -1)
  fail "${line:-simulation exited with status $status}, $assertions assertion failures"
fi
if [ "$assertions" -ne 0 ]; then
  fail "$assertions assertion failures"
fi
if ! python3 "$root/dv/model/check_trace.py" "$out" >"$out/tiering.log" 2>&1; then
  grep -E "^\[tiering\] job|ERROR|FAIL|Error" "$out/tiering.log" | head -24
  fail "DRAM read trace or counters differ from the tiering model, see $out/tiering.log"
fi
grep -E "^\[tiering\] job|^PASS tiering" "$out/tiering.log"
grep -E "^PASS" "$out/sim.log"
