#!/usr/bin/env bash
# Proves the default build of the compressor and the decompressor equivalent
# to their RTL at a given revision. Usage: equiv.sh <revision> [unit ...]
# EQUIV_STRIP names an instance of the gate whose flattened names lose their
# prefix, so that logic moved into a new submodule keeps the names it had.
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
  read_side() {
    echo "read_slang --top $top $(for f in rtl/bdn_pkg.sv ${sources[$top]}; do
      [ -f "$work/$1/$(basename "$f")" ] && printf '%s ' "$work/$1/$(basename "$f")"
    done)"
    echo "prep -top $top"
    echo "flatten"
  }

  # Renames of the stripped instance's names that the gate's top lacks
  : >"$work/rename.ys"
  if [ -n "${EQUIV_STRIP:-}" ]; then
    { read_side gate; echo "tee -q -o $work/wires.txt select -list w:*"; } >"$work/wires.ys"
    yosys -q "$work/wires.ys" >/dev/null 2>&1 || { echo "FAIL  $top (wire list)"; failed=1; continue; }
    sed -e "s|^$top/||" "$work/wires.txt" | awk -v prefix="$EQUIV_STRIP." '
      index($0, prefix) != 1 { top[$0] = 1; next }
      { inner[substr($0, length(prefix) + 1)] = 1 }
      END { for (name in inner) if (!(name in top)) printf "rename \\%s%s \\%s\n", prefix, name, name }
    ' >"$work/rename.ys"
  fi

  {
    for side in gold gate; do
      read_side "$side"
      if [ "$side" = gate ]; then
        echo "cd $top"
        cat "$work/rename.ys"
        echo "cd"
      fi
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
