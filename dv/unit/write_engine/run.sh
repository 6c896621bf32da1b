#!/usr/bin/env bash
# Build and run the write engine and header manager smoke benches

set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}/wre_hdr
export TMPDIR=${TMPDIR:-/tmp}

mkdir -p "$build"
cd "$root"

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 -Mdir "$build/obj" -o tb_write_path ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module tb_write_path \
  rtl/bdn_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/lib/bdn_arbiter.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_write_engine_tracker.sv \
  rtl/units/bdn_write_id_pool.sv \
  rtl/units/bdn_write_engine.sv \
  rtl/units/bdn_header_cache.sv \
  rtl/units/bdn_header_mgr.sv \
  rtl/check/bdn_write_engine_check.sv \
  rtl/check/bdn_write_id_pool_check.sv \
  rtl/check/bdn_header_mgr_check.sv \
  dv/unit/write_engine/tb_write_path.sv \
  >"$build/build.log" 2>&1 || { tail -40 "$build/build.log"; exit 3; }

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 -Mdir "$build/obj_cache" -o tb_header_cache ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module tb_header_cache \
  rtl/bdn_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_skid.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_header_cache.sv \
  rtl/units/bdn_header_mgr.sv \
  rtl/check/bdn_header_mgr_check.sv \
  dv/unit/write_engine/tb_header_cache.sv \
  >"$build/build_cache.log" 2>&1 || { tail -40 "$build/build_cache.log"; exit 3; }

sim=$build/obj/tb_write_path
failed=0

run() {
  local name=$1
  shift
  if "$sim" "$@" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/$name.coverage.dat"} \
    >"$build/$name.log" 2>&1 && grep -q '^PASS' "$build/$name.log"; then
    echo "pass  $name: $(grep -E '^(records|headers|send|lookups|writes|cancels)' "$build/$name.log" | tr '\n' ' ')"
  else
    echo "FAIL  $name (see $build/$name.log)"
    failed=1
    [[ -z ${STOP_ON_FAIL:-} ]] || exit 1
  fi
}

# Known failures: the run fails and is reported, but does not fail the bench
known() {
  local name=$1 reason=$2
  shift 2
  if "$sim" "$@" >"$build/$name.log" 2>&1 && grep -q '^PASS' "$build/$name.log"; then
    echo "pass  $name, listed as a known failure"
  else
    echo "KNOWN $name: $reason (see $build/$name.log)"
  fi
}

run clean_s1 +seed=1
run clean_fast_s2 +seed=2 +gap=0 +stall=0 +records=1000
run errors_s3 +seed=3 +error=15
# Dropped responses hold their write IDs until the IDs expire
run drops_s4 +seed=4 +drop=10 +timeout=200
# About 700 dropped responses without a reset, as in the fault campaign
run drops_many_s16 +seed=16 +drop=30 +timeout=200 +records=1000
run drops_short_s4 +seed=4 +drop=10 +timeout=200 +records=150
run mixed_s5 +seed=5 +error=10 +drop=5 +stall=50 +timeout=150
run rewrites_s6 +seed=6 +span=8 +records=600 +error=5
run late_s7 +seed=7 +late=10 +timeout=200
run raster_s8 +seed=8 +raster=1 +records=512 +gap=0 +stall=0 +invalidate=0
run raster_errors_s9 +seed=9 +raster=1 +records=512 +error=5 +drop=3 +late=3 +timeout=150
run abort_s10 +seed=10 +error=15 +drop=10 +timeout=150 \
  +abort_at=200
# One record per 27 cycles on average, above the compressor's 32, with the
# DRAM latency of the specification: the records must never wait
run rate_s12 +seed=12 +raster=1 +records=1024 +gap=80 +stall=0 +invalidate=0 \
  +latency_min=100 +latency=250 +timeout=1000 +max_stall=0
run reset_s13 +seed=13 +error=10 +drop=5 +timeout=150 +reset_at=230
run reset_raster_s14 +seed=14 +raster=1 +records=512 +gap=0 +stall=0 +reset_at=100
run abort_raster_s11 +seed=11 +raster=1 +records=512 +error=10 +drop=5 +late=5 +abort_at=300
# The first write of a record is answered after four write timeouts, when
# its entry holds the next record and that record's retry is outstanding.
# The answer must not count for the retry, which is dropped.
run held_reuse_s15 +seed=15 +raster=1 +records=2 +invalidate=0 +gap=0 +stall=0 +timeout=200 \
  +spacing=600 +script=HODD +hold_periods=4
# DRAM drops or holds every write of the first 160 records, so that more
# than 44 writes are owed at once and new writes take the IDs in turn. The
# flood ends after ten idle write timeouts, and the later records find free
# IDs again.
run flood_s17 +seed=17 +raster=1 +records=384 +flood=160 +timeout=150 +hold_periods=5 \
  +gap=0 +stall=10 +error=5 +drop=3 +min_owed=45
# Two records whose first writes are never answered, then a job with a
# fifth of the write timeout. Their IDs must stay out of the pool for eight
# write timeouts of the first job, or the new writes on them take answers
# that DRAM may still owe the old ones.
run late_reuse_s21 +seed=21 +raster=1 +records=400 +gap=0 +stall=0 +spacing=10 +invalidate=0 \
  +timeout=500 +script=DD +switch_at=2 +timeout_next=100
# AWREADY is rare, and the abort comes with the first recovered fault, so
# the retry still waits for the AW channel. It must not be issued, and the
# record and the line get their second fault record.
run abort_retry_s22 +seed=22 +raster=1 +records=200 +gap=0 +stall=0 +aw_stall=95 \
  +invalidate=0 +timeout=2000 +script=E +abort_on=record
run abort_line_retry_s23 +seed=23 +raster=1 +records=200 +gap=0 +stall=0 +aw_stall=95 \
  +invalidate=0 +timeout=2000 +line_error=100 +abort_on=line
run abort_retry_mixed_s24 +seed=24 +raster=1 +records=300 +gap=0 +stall=20 +aw_stall=90 \
  +timeout=400 +error=10 +drop=3 +late=3 +abort_on=record
# Each abort comes with a retry in the pick stage or in the cycle it is
# granted, and ends once the units are idle. The retry must be cancelled
# there and its ID given back to the pool. Record retries in the first run,
# header line retries in the second.
run abort_pick_cancel_s25 +seed=25 +raster=1 +records=300 +gap=0 +stall=20 +aw_stall=90 \
  +timeout=400 +error=15 +drop=3 +abort_on=pick +min_cancels=10
run abort_pick_cancel_line_s26 +seed=26 +raster=1 +records=300 +gap=0 +stall=20 +aw_stall=90 \
  +timeout=400 +line_error=40 +abort_on=pick +min_cancels=5

# Header cache against vectors from the model's header checks
sim=$build/obj_cache/tb_header_cache
for seed in 1 2; do
  for depth in 8 10; do
    name=cache_d${depth}_s${seed}
    python3 dv/unit/write_engine/gen_header_cache.py --seed $seed --depth $depth \
      --out "$build/$name.vec" --faults "$build/$name.faults"
    run $name +seed=$seed +vectors="$build/$name.vec" +faults="$build/$name.faults"
  done
done
run cache_stall_s3 +seed=3 +stall=70 +vectors="$build/cache_d8_s1.vec" \
  +faults="$build/cache_d8_s1.faults"

# Directed cases: miss buffer replacement with faults still waiting, a
# faulted miss beat fetched again, a fully faulted row swept out of its slot
# with the fault port held off, and failed header row reads
scenario() {
  local name=$1 scenario=$2 seed=$3 depth=$4
  shift 4
  python3 dv/unit/write_engine/gen_header_cache.py --scenario "$scenario" --seed "$seed" \
    --depth "$depth" --out "$build/$name.vec" --faults "$build/$name.faults"
  run "$name" +seed="$seed" +vectors="$build/$name.vec" +faults="$build/$name.faults" "$@"
}
scenario cache_miss_replace_s5 miss_replace 5 8 +hold=2000
scenario cache_miss_refetch_s6 miss_refetch 6 8 +latency=7
scenario cache_row_sweep_s7 row_sweep 7 8 +hold=5000
scenario cache_row_error_s8 row_error 8 10

# Fault output held off for most cycles, so the backlog is still owed when
# the window reuses the row slots
run cache_backlog_s4 +seed=4 +stall=90 +vectors="$build/cache_d10_s2.vec" \
  +faults="$build/cache_d10_s2.faults"

exit $failed
