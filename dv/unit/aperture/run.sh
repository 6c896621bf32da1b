#!/bin/sh
# Build and run the aperture and job control smoke bench, exit nonzero on any failure
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/apt_job"
mkdir -p "$build"
export TMPDIR=/tmp
cd "$root"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_apt_job --Mdir "$build/obj" -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 ${VERILATOR_COVERAGE_FLAGS:-} \
  rtl/bdn_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/lib/bdn_arbiter.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_aperture_write.sv \
  rtl/units/bdn_aperture_read.sv \
  rtl/units/bdn_aperture.sv \
  rtl/units/bdn_job_bitmap.sv \
  rtl/units/bdn_fault_filter.sv \
  rtl/units/bdn_fault_log.sv \
  rtl/units/bdn_job_regs.sv \
  rtl/units/bdn_job_ctrl.sv \
  rtl/check/bdn_aperture_check.sv \
  rtl/check/bdn_job_ctrl_check.sv \
  dv/unit/aperture/tb_apt_job.sv > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 3
}
"$build/obj/Vtb_apt_job" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/run.coverage.dat"} | tee "$build/run.log"
grep -q '^PASS' "$build/run.log"
