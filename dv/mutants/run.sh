#!/bin/bash
# Apply each mutant of mutants.tsv to a copy of the tree and run its test.
# Usage: run.sh ci|all. In ci mode only the units listed in ci_units.txt run.
# Test scripts exit 0 on pass, 1 on a failed check and 3 on a build error.
set -uo pipefail
mode=${1:-ci}
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=$root/build/mutants
mkdir -p "$work"

if [[ ! -s $table ]]; then
  echo "mutants: table $table missing or empty"
  exit 1
fi

units=""
if [[ $mode == ci ]]; then
  units=$(grep -v '^#' "$root/dv/mutants/ci_units.txt" 2>/dev/null || true)
fi

killed=0
survived=0
waived=0
errors=0
ran=0
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ $id == id ]] && continue
  if [[ $mode == ci ]] && ! grep -qx "$unit" <<<"$units"; then
    continue
  fi
  ran=$((ran + 1))
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' | tar -cf - -T -) | tar -xf - -C "$copy"
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit(f"line gone: {path}:{number}")
    number = hits[0] + 1
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id ERROR: could not apply"
    errors=$((errors + 1))
    continue
  fi
  (cd "$copy" && BUILD=build timeout 900 bash $test > "$work/$id.log" 2>&1)
  status=$?
  if [[ $status -eq 1 ]]; then
    echo "$id killed ($unit $file:$line) by $test"
    killed=$((killed + 1))
  elif [[ $status -eq 0 ]]; then
    if [[ -f $waivers ]] && grep -q "^$id"$'\t' "$waivers"; then
      echo "$id survived, waived: $(grep "^$id"$'\t' "$waivers" | cut -f2)"
      waived=$((waived + 1))
    else
      echo "$id SURVIVED ($unit $file:$line: $old -> $new) under $test"
      survived=$((survived + 1))
    fi
  else
    echo "$id ERROR: test exited $status (build error or time-out, not a kill), see $work/$id.log"
    errors=$((errors + 1))
  fi
done < "$table"

echo "mutants ($mode): $ran run, $killed killed, $survived survived, $waived waived, $errors errors"
if [[ $ran -eq 0 && $mode == ci ]]; then
  echo "mutants: no unit is listed for CI"
  exit 1
fi
[[ $survived -eq 0 && $errors -eq 0 ]]
