#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL with shuf and append them to mutants.tsv.

Half the rows come from control lines and half from datapath lines. Each row
takes the first operator of OPERATORS that applies to its line. Rows already in
the table are kept, so a later draw only adds rows.
"""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list, tried in this order
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" + 1'b1", " - 1'b1"),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|pointer|busy|full|empty|last|done|grant|"
    r"timeout|generation|pending|advance|retire|start|hold|abort|idle|enable"
)
SKIP = re.compile(r"^\s*(//|localparam|parameter|import|module|input|output|typedef|logic\b|\w+_t\s)")


def unit_of(path):
    name = path.stem
    if name.startswith(("bdn_job_", "bdn_fault_log")):
        return "job_ctrl"
    if name.startswith("bdn_header_"):
        return "header_mgr"
    for unit in ("aperture", "compressor", "write_engine", "ring", "fetch", "decompressor"):
        if name.startswith("bdn_" + unit):
            return unit
    return None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl" / "units").glob("bdn_*.sv")):
        unit = unit_of(path)
        if unit is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) or ("<=" not in text and "=" not in text and "if (" not in text):
                continue
            code = text.split("//")[0]
            for old, new in OPERATORS:
                if old in code:
                    kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                    mutated = code.replace(old, new, 1) + text[len(code):]
                    rows.append((unit, str(path.relative_to(ROOT)), number, kind, text, mutated))
                    break
    return rows


def shuffle(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    result = subprocess.run(["shuf", "--random-source=/dev/stdin", "-e", *lines],
                            input=source, capture_output=True, check=True)
    return result.stdout.decode().splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    rows = [row for row in candidates() if (row[1], str(row[2])) not in taken]
    keys = {f"{row[1]}:{row[2]}": row for row in rows}

    picked = []
    for kind in ("control", "datapath"):
        pool = [key for key, row in keys.items() if row[3] == kind]
        picked += shuffle(pool, args.seed)[: args.count // 2]

    tests = {
        "compressor": "dv/unit/compressor/run.sh",
        "decompressor": "dv/unit/decompressor/run.sh",
        "ring": "dv/unit/ring/run.sh",
        "fetch": "dv/unit/fetch/run.sh",
        "aperture": "dv/unit/aperture/run.sh",
        "job_ctrl": "dv/unit/aperture/run.sh",
        "write_engine": "dv/unit/write_engine/run.sh",
        "header_mgr": "dv/unit/write_engine/run.sh",
    }
    with TABLE.open("a" if existing else "w") as table:
        if not existing:
            table.write(HEADER)
        next_id = len(existing) + 1
        for key in picked:
            unit, file, number, kind, old, new = keys[key]
            test = tests.get(unit, "dv/scripts/run_tests.sh top smoke_nv12")
            table.write(f"M{next_id:02d}\t{unit}\t{file}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
