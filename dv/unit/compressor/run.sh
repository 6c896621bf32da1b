#!/usr/bin/env bash
# Build and run the compressor unit testbench against the reference model

set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}/compressor
export TMPDIR=${TMPDIR:-/tmp}
export PYTHONDONTWRITEBYTECODE=1

cd "$root"
mkdir -p "$build"

# Vectors from the model. The model's own files give every tile its own tag,
# which forces a drain between tiles, so most runs use tiles grouped into jobs.
model=dv/model/vectors.py
jobs=dv/unit/compressor/job_vectors.py
python3 $model --out "$build/mixed.vec" --source random --seed 1 --tiles 150
python3 $jobs --out "$build/directed.vec" --source directed --seed 2
python3 $jobs --out "$build/random.vec" --source random --seed 3 --tiles 600
python3 $jobs --out "$build/frames.vec" --source ffmpeg --seed 4 --tiles 400
python3 $jobs --out "$build/rate8.vec" --source random --depth 8 --seed 5 --tiles 400
python3 $jobs --out "$build/rate10.vec" --source random --depth 10 --seed 6 --tiles 400 --tag c3

# Simulator
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 -Mdir "$build/obj" -o bdn_compressor_tb ${VERILATOR_COVERAGE_FLAGS:-} \
  --top-module bdn_compressor_tb \
  rtl/bdn_pkg.sv \
  rtl/lib/bdn_fifo.sv \
  rtl/lib/bdn_ram_1r1w.sv \
  rtl/units/bdn_compressor_lane.sv \
  rtl/units/bdn_compressor_assembler.sv \
  rtl/units/bdn_compressor.sv \
  rtl/check/bdn_compressor_check.sv \
  dv/tb/checkers/bdn_tb_cover_codec.sv \
  dv/unit/compressor/bdn_compressor_tb.sv \
  >"$build/build.log" 2>&1 || { tail -40 "$build/build.log"; exit 3; }

sim=$build/obj/bdn_compressor_tb
failed=0

run() {
  local name=$1
  shift
  # Every flop starts from a random value before reset
  if "$sim" +verilator+rand+reset+2 +verilator+seed+$((${#name} + 17)) "$@" \
    ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/$name.coverage.dat"} >"$build/$name.log" 2>&1; then
    echo "pass  $name: $(grep -E '^(vectors|throughput)' "$build/$name.log" | tr '\n' ' ')"
  else
    echo "FAIL  $name (see $build/$name.log)"
    failed=1
    [[ -z ${STOP_ON_FAIL:-} ]] || exit 1
  fi
}

# Random gaps and backpressure
run mixed_s1 +vectors="$build/mixed.vec" +seed=1
run directed_s2 +vectors="$build/directed.vec" +seed=2
run directed_s3 +vectors="$build/directed.vec" +seed=3 +gap=50 +stall=60
run random_s4 +vectors="$build/random.vec" +seed=4
run random_s5 +vectors="$build/random.vec" +seed=5 +gap=5 +stall=80 +invalidate=20
run random_s6 +vectors="$build/random.vec" +seed=6 +gap=0 +stall=10
run frames_s7 +vectors="$build/frames.vec" +seed=7

# Reset in the middle of a tile
run reset_s8 +vectors="$build/random.vec" +seed=8 +reset_tile=100
run reset_s9 +vectors="$build/directed.vec" +seed=9 +gap=0 +stall=0 +reset_tile=30

# Full rate, output always ready
run rate8 +vectors="$build/rate8.vec" +seed=10 +gap=0 +stall=0 +invalidate=0
run rate10 +vectors="$build/rate10.vec" +seed=11 +gap=0 +stall=0 +invalidate=0

exit $failed
