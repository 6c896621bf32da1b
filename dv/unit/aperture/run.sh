#!/bin/sh
# Build and run the aperture and job control smoke bench, exit nonzero on any failure
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/apt_job"
mkdir -p "$build"
export TMPDIR=/tmp
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_apt_job --Mdir "$build/obj" --build-jobs 2 -j 2 ${VERILATOR_COVERAGE_FLAGS:-} \
  "$root/rtl/bdn_pkg.sv" \
  "$root/rtl/lib/bdn_fifo.sv" \
  "$root/rtl/lib/bdn_skid.sv" \
  "$root/rtl/lib/bdn_arbiter.sv" \
  "$root/rtl/lib/bdn_ram_1r1w.sv" \
  "$root/rtl/units/bdn_aperture_write.sv" \
  "$root/rtl/units/bdn_aperture_read.sv" \
  "$root/rtl/units/bdn_aperture.sv" \
  "$root/rtl/units/bdn_job_bitmap.sv" \
  "$root/rtl/units/bdn_fault_filter.sv" \
  "$root/rtl/units/bdn_fault_log.sv" \
  "$root/rtl/units/bdn_job_regs.sv" \
  "$root/rtl/units/bdn_job_ctrl.sv" \
  "$root/rtl/check/bdn_aperture_check.sv" \
  "$root/rtl/check/bdn_job_ctrl_check.sv" \
  "$root/dv/unit/aperture/tb_apt_job.sv" > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  exit 3
}
"$build/obj/Vtb_apt_job" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/run.coverage.dat"} | tee "$build/run.log"
grep -q '^PASS' "$build/run.log"
