#!/bin/bash
# Prove a surviving mutant equivalent to the original module with Yosys's
# equivalence passes (equiv_make, equiv_simple). Usage: equiv.sh <mutant id>
set -euo pipefail
id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
row=$(grep -P "^$id\t" "$root/dv/mutants/mutants.tsv")
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
top=$(basename "$file" .sv)
work=$root/${BUILD:-build}/equiv/$id
mkdir -p "$work"
cp "$root/$file" "$work/gold.sv"
cp "$root/$file" "$work/gate.sv"
python3 "$root/dv/mutants/apply.py" "$work/gate.sv" "$line" "$old" "$new"
library=$(grep -E '^rtl/(bdn_pkg|lib/)' "$root/rtl/bdn_fbc.f" | sed "s|^|$root/|" | tr '\n' ' ')
{
  for side in gold gate; do
    echo "read_slang $library $work/$side.sv --top $top"
    echo "prep -top $top"
    echo "flatten"
    echo "memory_map"
    echo "async2sync"
    echo "opt_clean"
    echo "rename $top $side"
    echo "design -stash $side"
  done
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "equiv_simple"
  echo "equiv_status -assert"
} > "$work/equiv.ys"
TMPDIR=/tmp yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null
grep -E "Equivalence successfully proven" "$work/equiv.log"
