#!/bin/bash
# Test runner. Usage: run_tests.sh ci | perf | coverage | top <test> [seed] | unit <name>
# Exit status: 0 pass, 1 a check failed, 3 a build failed. Tests listed in
# dv/tests/known_failures.txt are run and reported, and do not fail the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export BUILD=${BUILD:-build}
known=$root/dv/tests/known_failures.txt
failed=0
built_ok=1
summary=()

is_known() {
  grep -v '^#' "$known" 2>/dev/null | cut -f1 | grep -qx "$1"
}

run_one() {
  local name=$1
  shift
  local log=$BUILD/logs/$name.log
  mkdir -p "$BUILD/logs"
  local start=$SECONDS
  "$@" > "$log" 2>&1
  local status=$?
  local took=$((SECONDS - start))
  local verdict=PASS
  if [[ $status -ne 0 ]]; then
    if is_known "$name"; then
      verdict="FAIL (known issue, see README)"
    else
      verdict=FAIL
      failed=1
      [[ $status -eq 3 ]] && built_ok=0
      tail -n 30 "$log"
    fi
  elif is_known "$name"; then
    verdict="PASS (listed as a known failure)"
  fi
  grep -E '^(RESULT|MEASURE|pass|PASS|FAIL)|samples/clock|first-beat|samples per clock' "$log" | sed "s/^/  $name: /"
  summary+=("$(printf '%-28s %-34s %4ds' "$name" "$verdict" "$took")")
}

mode=${1:-ci}
case $mode in
  ci)
    run_one model python3 dv/model/test_model.py
    run_one unit_compressor bash dv/unit/compressor/run.sh
    run_one unit_decompressor bash dv/unit/decompressor/run.sh
    run_one unit_ring bash dv/unit/ring/run.sh
    run_one unit_aperture bash dv/unit/aperture/run.sh
    run_one unit_fetch bash dv/unit/fetch/run.sh
    run_one unit_verify bash dv/unit/verify/run.sh
    run_one unit_write_engine bash dv/unit/write_engine/run.sh
    while read -r test seed; do
      [[ -z $test || $test == \#* ]] && continue
      run_one "$test" bash dv/tb/run.sh "$test" "$seed"
    done < dv/tests/ci_tests.txt
    ;;
  perf)
    while read -r test seed; do
      [[ -z $test || $test == \#* ]] && continue
      run_one "$test" bash dv/tb/run.sh "$test" "$seed"
    done < dv/tests/perf_tests.txt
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

printf '%s\n' "${summary[@]}"
if [[ $failed -ne 0 ]]; then
  [[ $built_ok -eq 0 ]] && exit 3
  exit 1
fi
exit 0
