"""Tables of size and slack from the synthesis runs of make synth."""

import json
import re
import sys
from pathlib import Path

PARSER = "bdn_decompressor_parser"
TOP = "bdn_fbc"
SUMMARY_KEYS = ("design", "cells", "flops", "macros", "cell_area", "macro_area", "unrepaired_slack",
                "complete")
PATHS_SHOWN = 3


class ReportError(Exception):
    pass


def read_summary(path):
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SUMMARY_KEYS:
            raise ReportError(f"{path}: cannot parse line {line!r}")
        values[fields[0]] = fields[1]
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def path_kind(check):
    starts_at_port = check["source_path"][0]["instance"] == ""
    ends_at_port = check["type"] == "output_delay"
    if starts_at_port and ends_at_port:
        return "in2out"
    if starts_at_port:
        return "input"
    if ends_at_port:
        return "output"
    return "internal"


def levels(check):
    # Cells between launch and capture, counted by their driven outputs
    drivers = [point for point in check["source_path"]
               if point["instance"] != "" and "capacitance" in point]
    launched_by_cell = check["source_path"][0]["instance"] != ""
    return len(drivers) - (1 if launched_by_cell else 0)


def point_name(name):
    # Yosys appends the flop type to register names, which only adds noise
    return re.sub(r"\$_[A-Z0-9_]+_(?=/)", "", name)


def read_paths(path, required=True):
    try:
        checks = json.loads(path.read_text())["checks"]
    except (OSError, ValueError, KeyError) as error:
        raise ReportError(f"{path}: {error}") from error
    if not checks and required:
        raise ReportError(f"{path}: no timed path")
    paths = {}
    for check in checks:
        try:
            entry = {
                "kind": path_kind(check),
                "start": point_name(check["startpoint"]),
                "end": point_name(check["endpoint"]),
                "levels": levels(check),
                "slack": float(check["slack"]) * 1e12,
            }
        except (KeyError, IndexError, TypeError, ValueError) as error:
            raise ReportError(f"{path}: malformed path ({error})") from error
        key = (entry["start"], entry["end"])
        if key not in paths or entry["slack"] < paths[key]["slack"]:
            paths[key] = entry
    return sorted(paths.values(), key=lambda entry: entry["slack"])


def unit_results(work, unit):
    reports = work / "reports" / "asap7" / unit / "base"
    try:
        summary = read_summary(reports / "bdn_summary.txt")
        setup = read_paths(reports / "bdn_paths_max.json")
        hold = read_paths(reports / "bdn_paths_min.json")
        parser = read_paths(reports / "bdn_paths_parser.json", required=(unit == TOP))
    except OSError as error:
        raise ReportError(f"{unit}: {error}") from error
    if summary["design"] != unit or summary["complete"] != "1":
        raise ReportError(f"{unit}: summary belongs to {summary['design']} or is incomplete")
    internal = [entry for entry in setup if entry["kind"] == "internal"]
    return {
        "unit": unit,
        "cells": int(summary["cells"]),
        "flops": int(summary["flops"]),
        "macros": int(summary["macros"]),
        "area": float(summary["cell_area"]) + float(summary["macro_area"]),
        "worst": setup[0]["slack"],
        "internal": internal[0]["slack"] if internal else None,
        "hold": hold[0]["slack"],
        "paths": setup,
        "parser": parser,
        "unrepaired": float(summary["unrepaired_slack"]),
        "units": sub_units(reports / "bdn_units"),
    }


def sub_units(unit_dir):
    # Size of each sub-unit and the worst path inside it and between each
    # ordered pair, as timed after repair_design
    sizes = {}
    try:
        lines = (unit_dir / "size.txt").read_text().splitlines()
    except OSError as error:
        raise ReportError(f"{unit_dir}: {error}") from error
    for line in lines:
        fields = line.split()
        if len(fields) != 5:
            raise ReportError(f"{unit_dir}/size.txt: cannot parse line {line!r}")
        sizes[fields[0]] = {"cells": int(fields[1]), "flops": int(fields[2]),
                            "macros": int(fields[3]), "area": float(fields[4])}
    pairs = {}
    for path in sorted(unit_dir.glob("*.json")):
        source, sink = path.stem.split(".")
        found = read_paths(path, required=False)
        if found:
            pairs[(source, sink)] = found[0]
    return {"sizes": sizes, "pairs": pairs}


def slack_text(value):
    return "none" if value is None else f"{value:.0f}"


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    results = []
    failed = []
    for unit in units:
        try:
            results.append(unit_results(work, unit))
        except ReportError as error:
            print(f"report: {error}", file=sys.stderr)
            failed.append(unit)

    header = ("Unit", "Cells", "Flops", "Macros", "Area um2", "Worst ps", "Internal ps", "Hold ps")
    row_format = "{:<28} {:>8} {:>7} {:>7} {:>10} {:>9} {:>12} {:>8}"
    lines = [row_format.format(*header)]

    def row(result, label):
        return row_format.format(label, result["cells"], result["flops"], result["macros"],
                                 f"{result['area']:.0f}", slack_text(result["worst"]),
                                 slack_text(result["internal"]), slack_text(result["hold"]))

    for result in results:
        if result["unit"] != PARSER:
            lines.append(row(result, result["unit"]))
    for result in results:
        if result["unit"] == PARSER:
            lines.append("")
            lines.append(row(result, f"{PARSER} (alone)"))
    for unit in failed:
        lines.append(f"{unit:<28} FAILED")

    # The parser's own registers as timed inside each larger run
    for result in results:
        if result["unit"] != PARSER and result["parser"]:
            worst = result["parser"][0]
            lines.append(f"{PARSER} in {result['unit']}: {worst['slack']:.0f} ps, "
                         f"{worst['levels']} levels, {worst['start']} -> {worst['end']}")

    # Sub-units of a block run, with the paths inside and between them
    for result in results:
        units = result["units"]
        if len(units["sizes"]) < 2:
            continue
        lines.append("")
        lines.append(f"Units of {result['unit']} (worst slack before repair_design "
                     f"{result['unrepaired']:.0f} ps)")
        unit_format = "{:<16} {:>8} {:>7} {:>7} {:>10} {:>12}"
        lines.append(unit_format.format("Unit", "Cells", "Flops", "Macros", "Area um2",
                                        "Internal ps"))
        for name, size in sorted(units["sizes"].items()):
            inside = units["pairs"].get((name, name))
            lines.append(unit_format.format(name, size["cells"], size["flops"], size["macros"],
                                            f"{size['area']:.0f}",
                                            slack_text(inside["slack"] if inside else None)))
        lines.append("")
        lines.append(f"Paths between units of {result['unit']} (slack in ps)")
        for (source, sink), entry in sorted(units["pairs"].items(),
                                            key=lambda item: item[1]["slack"]):
            if source != sink:
                lines.append(f"  {source:>14} -> {sink:<14} {entry['slack']:>7.0f} "
                             f"{entry['levels']:>3} levels  {entry['start']} -> {entry['end']}")

    lines.append("")
    lines.append("Worst setup paths, slow corner, after repair_design (slack in ps)")
    for result in results:
        lines.append(f"{result['unit']}:")
        shown = [entry for entry in result["paths"] if entry["kind"] == "internal"][:PATHS_SHOWN]
        ports = [entry for entry in result["paths"] if entry["kind"] != "internal"][:1]
        for entry in shown + ports:
            lines.append(f"  {entry['kind']:<8} {entry['slack']:>7.0f} {entry['levels']:>3} levels  "
                         f"{entry['start']} -> {entry['end']}")

    text = "\n".join(lines) + "\n"
    print(text, end="")
    (work / "summary.txt").write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
