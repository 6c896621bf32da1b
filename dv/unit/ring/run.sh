#!/bin/sh
# Build and run the ring smoke bench, exit nonzero on any failure
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/ring"
mkdir -p "$build"
export TMPDIR=/tmp
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_ring --Mdir "$build/obj" --build-jobs 2 -j 2 ${VERILATOR_COVERAGE_FLAGS:-} \
  "$root/rtl/bdn_pkg.sv" \
  "$root/rtl/lib/bdn_fifo.sv" \
  "$root/rtl/lib/bdn_ram_sp.sv" \
  "$root/rtl/lib/bdn_ram_1r1w.sv" \
  "$root/rtl/units/bdn_ring_bank.sv" \
  "$root/rtl/units/bdn_ring_alloc.sv" \
  "$root/rtl/units/bdn_ring_index.sv" \
  "$root/rtl/units/bdn_ring_load.sv" \
  "$root/rtl/units/bdn_ring.sv" \
  "$root/rtl/check/bdn_ring_check.sv" \
  "$root/dv/unit/ring/tb_ring.sv" > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 3
}
"$build/obj/Vtb_ring" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/run.coverage.dat"} | tee "$build/run.log"
grep -q '^PASS' "$build/run.log"
