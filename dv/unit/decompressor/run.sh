#!/usr/bin/env bash
# Build and run the decompressor unit testbench; nonzero exit on any failure
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/decompressor
here=$root/dv/unit/decompressor
mkdir -p "$build"
export TMPDIR=/tmp

# Vectors from the model
python3 "$root/dv/model/vectors.py" --out "$build/random8.vec" --source random --depth 8 --tiles 300 --seed 11 > /dev/null
python3 "$root/dv/model/vectors.py" --out "$build/random10.vec" --source random --depth 10 --tiles 300 --seed 12 > /dev/null
python3 "$root/dv/model/vectors.py" --out "$build/directed8.vec" --source directed --depth 8 --seed 3 > /dev/null
python3 "$root/dv/model/vectors.py" --out "$build/directed10.vec" --source directed --depth 10 --seed 4 > /dev/null
python3 "$root/dv/model/vectors.py" --out "$build/lavfi8.vec" --source ffmpeg --depth 8 --tiles 300 --seed 5 > /dev/null
python3 "$root/dv/model/vectors.py" --out "$build/lavfi10.vec" --source ffmpeg --depth 10 --tiles 300 --seed 6 > /dev/null
python3 "$here/faults.py" --out "$build/faults8.vec" --depth 8 --seed 21 --directed
python3 "$here/faults.py" --out "$build/faults10.vec" --depth 10 --seed 22 --directed

# Build from the root, so that the C++ names the sources alike in every copy
# of the tree and the compiler cache can serve the mutant builds
cd "$root"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_decompressor --Mdir "$build/obj" -j "$(nproc)" --output-split 4000 --output-split-cfuncs 500 -o tb_decompressor ${VERILATOR_COVERAGE_FLAGS:-} \
  rtl/bdn_pkg.sv rtl/lib/bdn_fifo.sv \
  rtl/units/bdn_decompressor_parser.sv rtl/units/bdn_decompressor_lane.sv \
  rtl/units/bdn_decompressor_output.sv rtl/units/bdn_decompressor_load.sv \
  rtl/units/bdn_decompressor.sv rtl/check/bdn_decompressor_load_check.sv \
  rtl/check/bdn_decompressor_check.sv dv/unit/decompressor/tb_decompressor.sv > "$build/build.log" 2>&1 ||
  { tail -30 "$build/build.log"; exit 3; }

passed=0
failed=0
run() {
  local name=$1
  shift
  if "$build/obj/tb_decompressor" "$@" ${VERILATOR_COVERAGE_FLAGS:+"+verilator+coverage+file+$build/$name.coverage.dat"} \
    > "$build/$name.log" 2>&1 && grep -q '^PASS' "$build/$name.log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (see $build/$name.log)"
    grep -m 5 ERROR "$build/$name.log" || tail -5 "$build/$name.log"
    [[ -z ${STOP_ON_FAIL:-} ]] || exit 1
  fi
  grep -E "throughput|latency" "$build/$name.log" || true
}

for depth in 8 10; do
  run "random$depth" +vectors="$build/random$depth.vec" +mode=random +seed=$depth
  run "random${depth}_slow" +vectors="$build/random$depth.vec" +mode=random +seed=$((depth + 1)) +ready=30 +gaps=60
  run "directed$depth" +vectors="$build/directed$depth.vec" +mode=random +seed=5
  run "faults$depth" +vectors="$build/faults$depth.vec" +mode=random +seed=$((depth + 2))
  run "throughput$depth" +vectors="$build/random$depth.vec" +mode=throughput
  run "lavfi$depth" +vectors="$build/lavfi$depth.vec" +mode=throughput
  run "latency$depth" +vectors="$build/directed$depth.vec" +mode=latency
  run "reset$depth" +vectors="$build/faults$depth.vec" +mode=random +seed=$((depth + 3)) +resets=8
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
