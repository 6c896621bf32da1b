#!/usr/bin/env bash
# Build and run the verify read bench; nonzero exit on any failure
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/verify
mkdir -p "$build"
export TMPDIR=${TMPDIR:-/tmp}
cd "$root"

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 -Mdir "$build/obj" -o tb_fetch_verify ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module tb_fetch_verify \
  rtl/bdn_pkg.sv \
  rtl/units/bdn_fetch_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/units/bdn_fetch_tracker.sv \
  rtl/units/bdn_fetch_verify.sv \
  rtl/check/bdn_fetch_verify_check.sv \
  dv/unit/verify/tb_fetch_verify.sv \
  >"$build/build.log" 2>&1 || { tail -40 "$build/build.log"; exit 3; }

passed=0
failed=0
run() {
  local name=$1
  shift
  if "$build/obj/tb_fetch_verify" "$@" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/$name.coverage.dat"} \
    >"$build/$name.log" 2>&1 && grep -q '^PASS' "$build/$name.log"; then
    passed=$((passed + 1))
    echo "PASS $name: $(grep '^verify reads' "$build/$name.log")"
  else
    failed=$((failed + 1))
    echo "FAIL $name (see $build/$name.log)"
    grep -m 5 -E 'ERROR|Assertion|FAIL' "$build/$name.log" || tail -5 "$build/$name.log"
    [[ -z ${STOP_ON_FAIL:-} ]] || exit 1
  fi
}

run pass_s1 +test=pass +seed=1
run crc_fail_s2 +test=crc_fail +seed=2
run error_s3 +test=error +seed=3
run timeout_s4 +test=timeout +seed=4
run late_s5 +test=late +seed=5
run abort_s6 +test=abort +seed=6
run both_s7 +test=both +seed=7 +latency_min=20 +latency_max=40
run mixed_s8 +test=mixed +seed=8
run mixed_s9 +test=mixed +seed=9 +ready=20 +latency_min=4 +latency_max=12

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
