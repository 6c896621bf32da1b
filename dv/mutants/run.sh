#!/bin/bash
# Apply each mutant of mutants.tsv to a copy of the tree and run its test.
# Usage: run.sh ci|all. In ci mode only the units listed in ci_units.txt run.
# Test scripts exit 0 on pass, 1 on a failed check and 3 on a build error.
# A build error or a time-out is reported as an error, never as a kill.
set -uo pipefail
mode=${1:-ci}
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=$root/${BUILD:-build}/mutants
source "$root/dv/scripts/jobs.sh"
slots_init

# The copies differ in one line, so most of each simulator build comes from
# the compiler cache when one is installed
cache_init "$root"

# A bench stops at its first failing run, which is enough to kill a mutant
export STOP_ON_FAIL=1

rm -rf "$work"
mkdir -p "$work"

if [[ ! -s $table ]]; then
  echo "mutants: table $table missing or empty"
  exit 1
fi

units=""
if [[ $mode == ci ]]; then
  units=$(grep -v '^#' "$root/dv/mutants/ci_units.txt" 2>/dev/null || true)
fi

# One mutant: copy the tree, change one line, run the row's test
run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$work/$id start=$SECONDS
  mkdir -p "$copy"
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' | tar -cf - -T -) | tar -xf - -C "$copy"
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "error" > "$work/$id.result"
    echo "$id ERROR: line gone, could not apply"
    return
  fi
  # Each process of the test may use 20 minutes of processor time, and the
  # whole test two hours, so that a loaded machine does not turn a slow run
  # into an error
  (cd "$copy" && ulimit -t 1200 && BUILD=build timeout 7200 bash $test > "$work/$id.log" 2>&1)
  local status=$?
  local took="$((SECONDS - start)) s"
  if [[ $status -eq 1 ]]; then
    echo "killed" > "$work/$id.result"
    echo "$id killed ($unit $file:$line) by $test, $took"
  elif [[ $status -eq 0 ]]; then
    local kind
    kind=$(grep -P "^$id\t" "$waivers" 2>/dev/null | cut -f2)
    if [[ -n $kind ]]; then
      echo "$kind" > "$work/$id.result"
      echo "$id survived, $kind: $(grep -P "^$id\t" "$waivers" | cut -f3), $took"
    else
      echo "survived" > "$work/$id.result"
      echo "$id SURVIVED ($unit $file:$line: $old -> $new) under $test, $took"
    fi
  else
    echo "error" > "$work/$id.result"
    echo "$id ERROR: test exited $status (a build error or time-out, not a kill), see $work/$id.log"
    tail -n 20 "$work/$id.log"
  fi
  rm -rf "$copy"
}

# Rows of the selected units, one of each bench in turn with the benches
# that have the most runs first, so that the first build of each bench fills
# the compiler cache for the others
rank() {
  case $1 in
    dv/unit/fetch/*) echo 1 ;;
    dv/unit/decompressor/*) echo 2 ;;
    dv/unit/write_engine/*) echo 3 ;;
    dv/unit/compressor/*) echo 4 ;;
    *) echo 5 ;;
  esac
}
rows=()
declare -A turn
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ $id == id ]] && continue
  if [[ $mode == ci ]] && ! grep -qx "$unit" <<<"$units"; then
    continue
  fi
  turn[$test]=$((${turn[$test]:-0} + 1))
  rows+=("${turn[$test]}"$'\t'"$(rank "$test")"$'\t'"$id"$'\t'"$unit"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done < "$table"
ran=${#rows[@]}

while IFS=$'\t' read -r _ _ id unit file line old new test; do
  [[ -n $id ]] || continue
  slots_start run_mutant "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done < <(printf '%s\n' "${rows[@]}" | sort -s -t $'\t' -k1,1n -k2,2n)
wait

count() { cat "$work"/*.result 2>/dev/null | grep -cx "$1"; }
killed=$(count killed)
survived=$(count survived)
waived=$(count waived)
equivalent=$(count equivalent)
errors=$(count error)
missing=$((ran - killed - survived - waived - equivalent - errors))
echo "mutants ($mode): $ran run, $killed killed, $survived survived, $equivalent equivalent, $waived waived, $errors errors, $missing without a result, took $SECONDS s"
if [[ $ran -eq 0 ]]; then
  echo "mutants: no row selected"
  exit 1
fi
if [[ $(grep -cP '^M\d+\twaived\t' "$waivers") -gt 2 ]]; then
  echo "mutants: more than two rows are waived"
  exit 1
fi
[[ $survived -eq 0 && $errors -eq 0 && $missing -eq 0 ]]
