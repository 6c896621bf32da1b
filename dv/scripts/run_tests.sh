#!/bin/bash
# Test runner. Usage: run_tests.sh ci | perf | campaign | coverage | top <test> [seed] | unit <name>
# Exit status: 0 pass, 1 a check failed, 3 a build failed. Tests listed in
# dv/tests/known_failures.txt are run and reported, and do not fail the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export BUILD=${BUILD:-build}
known=$root/dv/tests/known_failures.txt
results=$BUILD/results
order=()
build_job=
source dv/scripts/jobs.sh
slots_init
cache_init "$root"

is_known() {
  grep -v '^#' "$known" 2>/dev/null | cut -f1 | cut -d' ' -f1 | grep -qx "$1"
}

# One test into its log, its verdict into the results folder
run_one() {
  local name=$1
  shift
  local log=$BUILD/logs/$name.log
  local start=$SECONDS
  "$@" > "$log" 2>&1
  echo "$? $((SECONDS - start))" > "$results/$name"
}

# Tests start in the background, each in a job slot
start_one() {
  order+=("$1")
  slots_start run_one "$@"
}

finish() {
  local failed=0 built_ok=1 summary=() name status took verdict
  wait
  for name in "${order[@]}"; do
    read -r status took < "$results/$name" || { status=1; took=0; }
    verdict=PASS
    if [[ $status -ne 0 ]]; then
      if is_known "$name"; then
        verdict="FAIL (known issue, see README)"
      else
        verdict=FAIL
        failed=1
        [[ $status -eq 3 ]] && built_ok=0
        echo "---- $name"
        tail -n 30 "$BUILD/logs/$name.log"
      fi
    elif is_known "$name"; then
      verdict="PASS (listed as a known failure)"
    fi
    grep -E '^(RESULT|MEASURE|pass|PASS|FAIL)|samples/clock|first-beat|samples per clock' \
      "$BUILD/logs/$name.log" | sed "s/^/  $name: /"
    summary+=("$(printf '%-28s %-34s %4ds' "$name" "$verdict" "$took")")
  done
  printf '%s\n' "${summary[@]}"
  if [[ $failed -ne 0 ]]; then
    [[ $built_ok -eq 0 ]] && exit 3
    exit 1
  fi
  exit 0
}

# The testbench build for every top-level test, started first because it
# takes longest
start_build() {
  start_one tb_build bash dv/tb/run.sh --build
  build_job=$!
}

# Top-level tests of a list, once the shared build has passed
run_list() {
  local list=$1 test seed status
  wait "$build_job"
  read -r status _ < "$results/tb_build" || status=3
  if [[ $status -ne 0 ]]; then
    finish
  fi
  while read -r test seed; do
    [[ -z $test || $test == \#* ]] && continue
    start_one "$test" bash dv/tb/run.sh "$test" "$seed"
  done < "$list"
}

mkdir -p "$BUILD/logs"
rm -rf "$results"
mkdir -p "$results"

mode=${1:-ci}
case $mode in
  ci)
    start_build
    start_one unit_fetch bash dv/unit/fetch/run.sh
    start_one unit_decompressor bash dv/unit/decompressor/run.sh
    start_one unit_write_engine bash dv/unit/write_engine/run.sh
    start_one unit_compressor bash dv/unit/compressor/run.sh
    start_one model python3 dv/model/test_model.py
    start_one model_tiering python3 dv/model/test_tiering.py
    start_one unit_verify bash dv/unit/verify/run.sh
    start_one unit_ring bash dv/unit/ring/run.sh
    start_one unit_aperture bash dv/unit/aperture/run.sh
    run_list dv/tests/ci_tests.txt
    finish
    ;;
  perf)
    start_build
    run_list dv/tests/perf_tests.txt
    finish
    ;;
  campaign)
    start_build
    run_list dv/tests/campaign_tests.txt
    finish
    ;;
  coverage)
    bash dv/scripts/coverage.sh
    exit $?
    ;;
  top)
    bash dv/tb/run.sh "$2" "${3:-1}"
    exit $?
    ;;
  unit)
    bash "dv/unit/$2/run.sh"
    exit $?
    ;;
  *)
    echo "run_tests.sh: unknown mode $mode"
    exit 1
    ;;
esac
