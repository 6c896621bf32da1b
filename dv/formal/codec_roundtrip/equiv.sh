#!/usr/bin/env bash
# Proves the default build of the compressor and the decompressor equivalent
# to their RTL at a given revision. Usage: equiv.sh <revision> [unit ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
revision=$1
shift
units=("$@")
[ ${#units[@]} -gt 0 ] || units=(bdn_compressor bdn_decompressor)
export TMPDIR=${TMPDIR:-/tmp}

declare -A sources=(
  [bdn_compressor]="rtl/lib/bdn_fifo.sv rtl/lib/bdn_ram_1r1w.sv rtl/units/bdn_compressor_lane.sv
    rtl/units/bdn_compressor_assembler.sv rtl/units/bdn_compressor.sv"
  [bdn_decompressor]="rtl/lib/bdn_fifo.sv rtl/units/bdn_decompressor_parser.sv
    rtl/units/bdn_decompressor_lane.sv rtl/units/bdn_decompressor_output.sv
    rtl/units/bdn_decompressor_load.sv rtl/units/bdn_decompressor.sv"
)

failed=0
for top in "${units[@]}"; do
  work=$root/${BUILD:-build}/equiv_default/$top
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  # A file that the revision does not have yet is left out of its side
  for file in rtl/bdn_pkg.sv ${sources[$top]}; do
    if git -C "$root" cat-file -e "$revision:$file" 2>/dev/null; then
      git -C "$root" show "$revision:$file" >"$work/gold/$(basename "$file")"
    fi
    cp "$root/$file" "$work/gate/$(basename "$file")"
  done
  {
    for side in gold gate; do
      echo "read_slang --top $top $(for f in rtl/bdn_pkg.sv ${sources[$top]}; do
        [ -f "$work/$side/$(basename "$f")" ] && printf '%s ' "$work/$side/$(basename "$f")"
      done)"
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
    echo "equiv_struct"
    echo "equiv_simple -seq 2"
    echo "equiv_induct"
    echo "equiv_status -assert"
  } >"$work/equiv.ys"
  if yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null 2>&1 &&
    grep -q "Equivalence successfully proven" "$work/equiv.log"; then
    echo "PASS  $top equivalent to $revision"
  else
    echo "FAIL  $top (see $work/equiv.log)"
    failed=1
  fi
done
exit $failed
