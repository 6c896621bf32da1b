#!/bin/sh
# Build and run the ring smoke bench, exit nonzero on any failure
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/ring"
mkdir -p "$build"
export TMPDIR=/tmp
cd "$root"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_ring --Mdir "$build/obj" -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 ${VERILATOR_COVERAGE_FLAGS:-} \
  rtl/bdn_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_ram_sp.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_ring_bank.sv \
  rtl/units/bdn_ring_alloc.sv \
  rtl/units/bdn_ring_index.sv \
  rtl/units/bdn_ring_load.sv \
  rtl/units/bdn_ring.sv \
  rtl/check/bdn_ring_check.sv \
  dv/unit/ring/tb_ring.sv > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 3
}
"$build/obj/Vtb_ring" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/run.coverage.dat"} | tee "$build/run.log"
grep -q '^PASS' "$build/run.log"
