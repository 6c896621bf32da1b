#!/usr/bin/env bash
# Line and branch coverage of rtl/units and rtl/lib over the CI tests, and
# the cover points of the test plan.
# Usage: coverage.sh [build | report]. build makes the top-level testbench's
# coverage build only, and report merges the data of the last run again.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${BUILD:-build}/coverage
report=$build/report
target=90
export TMPDIR=/tmp
start=$SECONDS

fail() {
  echo "coverage: FAIL: $*"
  echo "coverage: total run time $((SECONDS - start)) s"
  exit 1
}

command -v verilator_coverage >/dev/null || fail "verilator_coverage is not installed"
coverage_flags="--coverage-line --coverage-user"
source dv/scripts/jobs.sh
slots_init
cache_init "$root"

# The testbench build alone, which make ci starts beside lint and elaboration
# because it is the longest step before the top-level tests. The test run
# below finds it up to date.
if [[ ${1:-run} == build ]]; then
  BUILD=$build VERILATOR_COVERAGE_FLAGS=$coverage_flags bash dv/tb/run.sh --build
  status=$?
  echo "coverage: testbench build took $((SECONDS - start)) s, status $status"
  exit $status
fi

# Data left from an earlier run would be merged as if this run had made it.
# With "report" the data of the last run is merged again without a rerun.
mkdir -p "$build"
stamp=$build/start.stamp
tests=0
if [[ ${1:-run} != report ]]; then
  find "$build" -name '*coverage.dat' -delete
  touch "$stamp"

  # Tests, with the coverage builds in their own folder
  BUILD=$build VERILATOR_COVERAGE_FLAGS=$coverage_flags bash dv/scripts/run_tests.sh ci
  tests=$?
  echo "coverage: test run took $((SECONDS - start)) s, status $tests"
fi
[[ -f $stamp ]] || fail "no earlier run to report on"
rm -rf "$report"
mkdir -p "$report/data"

# One data file per simulation. A run that has a log but left no data file
# crashed or stopped before its final write, and counts as a failure.
missing=0
units=(apt_job ring compressor decompressor fetch verify wre_hdr)
for unit in "${units[@]}"; do
  folder=$build/$unit
  found=0
  while read -r log; do
    name=$(basename "$log" .log)
    case $name in
      build | build_*) continue ;;
    esac
    if [[ -f $folder/$name.coverage.dat ]]; then
      found=$((found + 1))
    else
      echo "coverage: no data file for $unit run $name"
      missing=1
    fi
  done < <(find "$folder" -maxdepth 1 -name '*.log' -newer "$stamp" 2>/dev/null)
  if [[ $found -eq 0 ]]; then
    echo "coverage: no data from the $unit bench"
    missing=1
  fi
done
# A known failure stops at its first error before the final write, so its
# missing data is reported and does not fail the run
while read -r test seed; do
  [[ -z $test || $test == \#* ]] && continue
  if [[ ! -f $build/tb/$test/coverage.dat ]]; then
    if grep -v '^#' dv/tests/known_failures.txt 2>/dev/null | cut -f1 | grep -qx "$test"; then
      echo "coverage: no data file for top-level test $test seed $seed (known failure, see README)"
    else
      echo "coverage: no data file for top-level test $test seed $seed"
      missing=1
    fi
  fi
done <dv/tests/ci_tests.txt

# Benches name sources both from the root and by absolute path, so the
# paths are made relative before the merge to give one record per file
count=0
: >"$report/origins.txt"
while read -r data; do
  count=$((count + 1))
  sed "s|$root/||g" "$data" >"$report/data/$count.dat"
  origin=${data#"$build"/}
  echo "$count ${origin%coverage.dat}" >>"$report/origins.txt"
done < <(find "$build" -name '*coverage.dat' -newer "$stamp" | sort)
[[ $count -gt 0 ]] || fail "no coverage data was written"
echo "coverage: merging $count data files"

# Merge, lcov data and annotated sources
verilator_coverage --write "$report/merged.dat" "$report"/data/*.dat \
  >"$report/merge.log" 2>&1 || fail "merge failed, see $report/merge.log"
verilator_coverage --write-info "$report/merged.info" "$report/merged.dat" \
  >>"$report/merge.log" 2>&1 || fail "lcov export failed, see $report/merge.log"
verilator_coverage --annotate-all --annotate "$report/annotate" "$report/merged.dat" \
  >>"$report/merge.log" 2>&1 || fail "annotation failed, see $report/merge.log"

# Figures per unit against the target
python3 - "$report" "$target" dv/coverage/exclusions.txt <<'EOF' | tee "$report/summary.txt"
import collections
import pathlib
import re
import sys

report = pathlib.Path(sys.argv[1])
target = float(sys.argv[2])
exclusion_file = pathlib.Path(sys.argv[3])
errors = []

measured_dirs = ("rtl/units/", "rtl/lib/")
# Verilator files the arms of an else-if chain and case items as line
# points, and the other if, else and ?: arms as branch points
arm_comments = {"if", "else", "elsif", "case"}


def unit_of(path):
    name = pathlib.Path(path).stem
    if path.startswith("rtl/lib/"):
        return "lib"
    for unit in ("decompressor", "compressor", "aperture", "fetch", "ring",
                 "write_engine", "header"):
        if name.startswith("bdn_" + unit):
            return unit
    if name.startswith("bdn_job") or name == "bdn_fault_log":
        return "job_ctrl"
    if name == "bdn_write_id_pool":
        return "write_engine"
    return name


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Exclusions: the file, then a line range, a function or a quoted source
# text, then the reason
exclusions = []
if not exclusion_file.is_file():
    errors.append(f"{exclusion_file} is missing")
else:
    pattern = re.compile(r'^(\S+?)(?::(\d+)-(\d+))?\s+(?:function\s+(\w+)\s+|"([^"]+)"\s+)?(\S.*)$')
    for number, text in enumerate(exclusion_file.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            errors.append(f"{exclusion_file}:{number}: no reason given")
            continue
        path, first, last, function, quoted, reason = match.groups()
        if re.match(r'^(function\s+\w+|")', reason):
            errors.append(f"{exclusion_file}:{number}: no reason given")
            continue
        if not pathlib.Path(path).is_file():
            errors.append(f"{exclusion_file}:{number}: {path} does not exist")
            continue
        source = pathlib.Path(path).read_text().splitlines()
        if first:
            chosen = set(range(int(first), int(last) + 1))
            where = f"{first}-{last}"
            if not 1 <= int(first) <= int(last) <= len(source):
                errors.append(f"{exclusion_file}:{number}: range outside {path}")
                continue
        elif function:
            chosen = set()
            inside = False
            for line, code in enumerate(source, 1):
                if re.search(rf"\bfunction\b.*\b{function}\s*\(", code):
                    inside = True
                if inside:
                    chosen.add(line)
                if inside and re.search(r"\bendfunction\b", code):
                    break
            where = f"function {function}"
        elif quoted:
            # A matched line that opens a begin takes its block with it, up to
            # the end that closes it. A closing "end else" line belongs to the
            # next arm and stays measured.
            chosen = set()
            for line, code in enumerate(source, 1):
                if quoted not in code:
                    continue
                chosen.add(line)
                text = re.sub(r"//.*", "", code[code.index(quoted):])
                text = re.sub(r"^\s*end\b", "", text)
                depth = len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
                for inner, text in enumerate(source[line:], line + 1):
                    if depth <= 0:
                        break
                    text = re.sub(r"//.*", "", text)
                    for token in re.finditer(r"\b(begin|end)\b", text):
                        depth += 1 if token.group(1) == "begin" else -1
                        if depth == 0:
                            if not text[token.end():].strip().startswith("else"):
                                chosen.add(inner)
                            break
                    else:
                        chosen.add(inner)
            where = f'"{quoted}"'
        else:
            chosen = set(range(1, len(source) + 1))
            where = "whole file"
        if not chosen:
            errors.append(f"{exclusion_file}:{number}: {where} not found in {path}")
            continue
        exclusions.append([path, chosen, where, reason, 0])


def excluded(path, line):
    for entry in exclusions:
        if entry[0] == path and line in entry[1]:
            entry[4] += 1
            return True
    return False


# Lines from the lcov export
lines = collections.defaultdict(dict)
source = None
known = ("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN:", "FNDA:", "FNF:",
         "FNH:")
for number, text in enumerate((report / "merged.info").read_text().splitlines(), 1):
    if text.startswith("SF:"):
        source = text[3:]
    elif text.startswith("DA:"):
        match = re.match(r"^DA:(\d+),(\d+)$", text)
        if not match or source is None:
            errors.append(f"merged.info:{number}: cannot parse {text!r}")
            continue
        line, hits = int(match.group(1)), int(match.group(2))
        lines[source][line] = lines[source].get(line, 0) + hits
    elif text == "end_of_record":
        source = None
    elif not text.startswith(known):
        errors.append(f"merged.info:{number}: cannot parse {text!r}")

# Branch arms and cover properties from the merged data. An arm is one
# side of an if or ?:, or one case item, and counts once over all instances.
arms = collections.defaultdict(int)
covers = collections.defaultdict(int)
data = (report / "merged.dat").read_text().splitlines()
if not data or not data[0].startswith("# SystemC::Coverage"):
    errors.append("merged.dat: no header")
for number, text in enumerate(data[1:], 2):
    match = re.match(r"^C '(.*)' (\d+)$", text)
    if not match:
        errors.append(f"merged.dat:{number}: cannot parse {text!r}")
        continue
    fields = dict(re.findall(r"\x01([^\x02]*)\x02([^\x01]*)", match.group(1)))
    hits = int(match.group(2))
    if not {"f", "l", "t"} <= fields.keys():
        errors.append(f"merged.dat:{number}: point without file, line or type")
        continue
    kind = fields["t"]
    place = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
    if kind == "branch" or (kind == "line" and fields.get("o") in arm_comments):
        arms[place] += hits
    elif kind == "user":
        covers[(fields["f"], fields.get("o", ""))] += hits

# Totals per file, after the exclusions
files = collections.defaultdict(lambda: [0, 0, 0, 0])
uncovered = collections.defaultdict(list)
for path, counts in lines.items():
    if not path.startswith(measured_dirs):
        continue
    for line, hits in counts.items():
        if excluded(path, line):
            continue
        files[path][1] += 1
        if hits:
            files[path][0] += 1
        else:
            uncovered[path].append(line)
missed_arms = collections.defaultdict(list)
for (path, line, _, comment), hits in arms.items():
    if not path.startswith(measured_dirs) or excluded(path, line):
        continue
    files[path][3] += 1
    if hits:
        files[path][2] += 1
    else:
        missed_arms[path].append(f"{line}:{comment}")

for entry in exclusions:
    if entry[4] == 0:
        errors.append(f"exclusion {entry[0]} {entry[2]} matches no measured "
                      "line or branch")

# Every design file must have been measured. Verilator gives a file that
# holds only assigns and instances no points, so those are listed apart.
structural = []
for folder in measured_dirs:
    for path in sorted(pathlib.Path(folder).glob("*.sv")):
        if str(path) in files:
            continue
        code = re.sub(r"//.*", "", path.read_text())
        if re.search(r"\b(always\w*|initial|function|task)\b|\?", code):
            errors.append(f"{path} has no coverage data, no bench ran it")
        else:
            structural.append(str(path))

# Per file and per unit
units = collections.defaultdict(lambda: [0, 0, 0, 0])
print()
print(f"{'file':42} {'lines':>16} {'branches':>16}")
for path in sorted(files):
    counts = files[path]
    for index in range(4):
        units[unit_of(path)][index] += counts[index]
    print(f"{path:42} {counts[0]:5}/{counts[1]:<5} {percent(counts[0], counts[1]):5.1f}%"
          f" {counts[2]:5}/{counts[3]:<5} {percent(counts[2], counts[3]):5.1f}%")
total = [sum(counts[index] for counts in units.values()) for index in range(4)]
print()
print(f"{'unit':42} {'lines':>16} {'branches':>16}")
for unit in sorted(units):
    counts = units[unit]
    print(f"{unit:42} {counts[0]:5}/{counts[1]:<5} {percent(counts[0], counts[1]):5.1f}%"
          f" {counts[2]:5}/{counts[3]:<5} {percent(counts[2], counts[3]):5.1f}%")
for path in structural:
    print(f"{path:42} no procedural code, so no points")
print(f"{'total':42} {total[0]:5}/{total[1]:<5} {percent(total[0], total[1]):5.1f}%"
      f" {total[2]:5}/{total[3]:<5} {percent(total[2], total[3]):5.1f}%")

# Largest runs of unhit lines, joined across gaps of two lines
ranges = []
for path, missed in uncovered.items():
    missed.sort()
    first = last = missed[0]
    count = 1
    for line in missed[1:]:
        if line - last <= 3:
            last = line
            count += 1
        else:
            ranges.append((count, path, first, last))
            first = last = line
            count = 1
    ranges.append((count, path, first, last))
ranges.sort(key=lambda item: (-item[0], item[1], item[2]))
print()
print("largest unhit areas (unhit lines, file:first-last):")
for count, path, first, last in ranges[:20]:
    print(f"  {count:4}  {path}:{first}-{last}")
print()
print("unhit branch arms per file (line:kind):")
for path in sorted(missed_arms, key=lambda item: -len(missed_arms[item])):
    shown = " ".join(sorted(missed_arms[path], key=lambda item: int(item.split(":")[0]))[:12])
    more = len(missed_arms[path]) - 12
    print(f"  {len(missed_arms[path]):4}  {path}: {shown}{f' (+{more})' if more > 0 else ''}")

# Cover points: every labelled cover property in the testbench checkers and
# in rtl/check must reach the data and be hit at least once. Points bound
# into several instances count together.
declared = {}
for folder in ("dv/tb/checkers", "rtl/check"):
    for path in sorted(pathlib.Path(folder).glob("*.sv")):
        code = re.sub(r"//.*", "", path.read_text())
        for match in re.finditer(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b", code):
            line = code.count("\n", 0, match.start()) + 1
            if not match.group(1):
                errors.append(f"{path}:{line}: cover property without a label")
                continue
            declared[(str(path), match.group(1))] = line

origins = {}
for text in (report / "origins.txt").read_text().splitlines():
    number, origin = text.split(" ", 1)
    origin = origin.rstrip("./")
    origins[f"{number}.dat"] = origin[3:] if origin.startswith("tb/") else origin
hit_by = collections.defaultdict(set)
for data_file in sorted((report / "data").glob("*.dat")):
    for text in data_file.read_text().splitlines()[1:]:
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match or int(match.group(2)) == 0:
            continue
        fields = dict(re.findall(r"\x01([^\x02]*)\x02([^\x01]*)", match.group(1)))
        if fields.get("t") == "user":
            hit_by[(fields.get("f", ""), fields.get("o", ""))].add(origins.get(data_file.name, data_file.name))

print()
print(f"cover points: {len(declared)} written, {sum(1 for key in declared if covers.get(key))} hit")
for key in sorted(declared, key=lambda item: (item[0], declared[item])):
    path, name = key
    hits = covers.get(key)
    tests = sorted(hit_by.get(key, ()))
    shown = " ".join(tests[:4]) + (f" (+{len(tests) - 4})" if len(tests) > 4 else "")
    print(f"  {hits if hits is not None else '-':>9}  {name:28} {shown}")
    if hits is None:
        errors.append(f"cover point {name} ({path}) is not in the coverage data")
    elif hits == 0:
        errors.append(f"cover point {name} ({path}) was never hit")
for path, name in sorted(covers):
    if (path, name) not in declared:
        errors.append(f"cover point {name} in the data has no labelled source in {path}")

for unit in sorted(units):
    counts = units[unit]
    if percent(counts[0], counts[1]) < target or percent(counts[2], counts[3]) < target:
        print(f"note: unit {unit} is below {target:.0f}% on its own")

print()
for entry in exclusions:
    print(f"excluded {entry[0]} {entry[2]} ({entry[4]} lines and arms): {entry[3]}")
print(f"target {target:.0f}% of lines and branches: lines {percent(total[0], total[1]):.2f}%, "
      f"branches {percent(total[2], total[3]):.2f}%")
for error in errors:
    print(f"coverage: FAIL: {error}")
if errors or total[1] == 0 or total[3] == 0:
    sys.exit(2)
if percent(total[0], total[1]) < target or percent(total[2], total[3]) < target:
    print("coverage: FAIL: below target")
    sys.exit(1)
EOF
figures=$?

echo "coverage: annotated sources in $report/annotate, lcov data in $report/merged.info"
echo "coverage: figures in $report/summary.txt"
echo "coverage: total run time $((SECONDS - start)) s"
status=0
[[ $tests -ne 0 ]] && echo "coverage: FAIL: a test failed, see the summary above" && status=1
[[ $missing -ne 0 ]] && echo "coverage: FAIL: coverage data is missing" && status=1
[[ $figures -ne 0 ]] && status=1
exit $status
