"""Pass or fail of each laid-out unit from the reports of make pnr."""

import json
import re
import sys
from pathlib import Path

SUMMARY_KEYS = ("design", "stage", "parasitics", "cells", "macros", "cell_area", "macro_area",
                "core_area", "nets", "routed_nets", "reset_port", "port_reference", "port_latency",
                "complete")
CORNERS = (("WC", "slow"), ("BC", "fast"))
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")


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


def worst_path(path):
    try:
        checks = json.loads(path.read_text())["checks"]
        worst = min(checks, key=lambda check: float(check["slack"]))
        return {
            "slack": float(worst["slack"]) * 1e12,
            "start": worst["startpoint"],
            "end": worst["endpoint"],
        }
    except (OSError, ValueError, KeyError, TypeError) as error:
        raise ReportError(f"{path}: {error}") from error


def reset_checks(path):
    try:
        return len(json.loads(path.read_text())["checks"])
    except (OSError, ValueError, KeyError, TypeError) as error:
        raise ReportError(f"{path}: {error}") from error


def route_violations(log):
    # The router prints the count after each of its iterations, and the
    # last count is what the layout keeps.
    try:
        counts = VIOLATIONS.findall(log.read_text())
    except OSError as error:
        raise ReportError(f"{log}: {error}") from error
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return int(counts[-1])


def run_time(log_dir):
    # Flow steps only, because the make run logs of our own scripts carry
    # no elapsed time and the .tmp logs belong to a step still running
    logs = sorted(log for log in log_dir.glob("[0-9]*.log") if not log.name.endswith(".tmp.log"))
    if not any(log.stem == "6_report" for log in logs):
        raise ReportError(f"{log_dir}: no final report log")
    seconds = 0.0
    for log in logs:
        match = ELAPSED.search(log.read_text(errors="replace"))
        if not match:
            raise ReportError(f"{log}: no elapsed time")
        hours, minutes, secs = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def netlist_check(path, unit):
    try:
        text = path.read_text()
    except OSError as error:
        raise ReportError(f"{path}: {error}") from error
    return f"PASS {unit} netlist" in text


def unit_results(work, unit):
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    summary = read_summary(reports / "bdn_pnr.txt") if (reports / "bdn_pnr.txt").exists() \
        else None
    if summary is None:
        raise ReportError(f"{unit}: no sign-off summary")
    if summary["design"] != unit or summary["complete"] != "1":
        raise ReportError(f"{unit}: summary belongs to {summary['design']} or is incomplete")
    cell_area = float(summary["cell_area"])
    macro_area = float(summary["macro_area"])
    core_area = float(summary["core_area"])
    if core_area <= 0:
        raise ReportError(f"{unit}: no core area")
    result = {
        "unit": unit,
        "stage": summary["stage"],
        "parasitics": summary["parasitics"],
        "cells": int(summary["cells"]),
        "macros": int(summary["macros"]),
        "area": cell_area + macro_area,
        "utilization": 100 * (cell_area + macro_area) / core_area,
        "nets": int(summary["nets"]),
        "routed": int(summary["routed_nets"]),
        "drc": route_violations(logs / "5_2_route.log"),
        "seconds": run_time(logs),
        "netlist": netlist_check(reports / "bdn_netlist.txt", unit),
    }
    for corner, name in CORNERS:
        for delay, check in (("max", "setup"), ("min", "hold")):
            result[f"{check}_{name}"] = worst_path(reports / f"bdn_pnr_{corner}_{delay}.json")
    result["reset_port"] = summary["reset_port"] == "1"
    result["port_reference"] = summary["port_reference"]
    result["port_latency"] = summary["port_latency"]
    result["reset_checks"] = {
        f"{check} {name}": reset_checks(reports / f"bdn_pnr_{corner}_{delay}_reset.json")
        for corner, name in CORNERS
        for delay, check in (("max", "recovery"), ("min", "removal"))
    }
    return result


def failures(result):
    found = []
    if result["stage"] != "6_final" or result["parasitics"] != "spef":
        found.append("not timed on the final extracted layout")
    if result["nets"] == 0 or result["routed"] != result["nets"]:
        found.append(f"{result['nets'] - result['routed']} nets unrouted")
    if result["drc"] != 0:
        found.append(f"{result['drc']} router DRC violations")
    if not result["netlist"]:
        found.append("control outputs unknown after reset in the final netlist")
    if result["port_reference"] == "none" and result["unit"] != "bdn_fbc":
        found.append("port delays count from no register clock pin")
    if result["reset_port"]:
        for check, count in result["reset_checks"].items():
            if count == 0:
                found.append(f"reset release not timed ({check})")
    for key in ("setup_slow", "hold_slow", "setup_fast", "hold_fast"):
        path = result[key]
        if path["slack"] < 0:
            found.append(f"{key.replace('_', ' ')} {path['slack']:.1f} ps "
                         f"{path['start']} -> {path['end']}")
    return found


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    lines = []
    status = 0
    for unit in units:
        try:
            result = unit_results(work, unit)
        except ReportError as error:
            lines.append(f"pnr: {unit} FAIL {error}")
            status = 1
            continue
        problems = failures(result)
        verdict = "FAIL" if problems else "PASS"
        status |= bool(problems)
        lines.append(
            f"pnr: {unit} {verdict} cells {result['cells']} macros {result['macros']} "
            f"area {result['area']:.0f} um2 utilization {result['utilization']:.1f} % "
            f"setup {result['setup_slow']['slack']:.1f}/{result['setup_fast']['slack']:.1f} ps "
            f"hold {result['hold_slow']['slack']:.1f}/{result['hold_fast']['slack']:.1f} ps "
            f"(slow/fast) routed {result['routed']}/{result['nets']} nets "
            f"drc {result['drc']} netlist {'PASS' if result['netlist'] else 'FAIL'} "
            f"ports from {result['port_reference']} at {result['port_latency']} ps "
            f"time {result['seconds'] / 60:.1f} min")
        for problem in problems:
            lines.append(f"pnr: {unit}   {problem}")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    (work / "summary.txt").write_text(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
