"""Port budgets of the layout pieces from the port times of syn/budgets.tcl."""

import math
import sys
from collections import defaultdict
from pathlib import Path

EDGES = ("rise", "fall")
RESET_PORT = "rst_n"
TIGHT_MARGIN = 25.0


def finite(value):
    return math.isfinite(value)


def read_table(path):
    ports = defaultdict(lambda: defaultdict(list))
    directions = defaultdict(dict)
    feedthroughs = defaultdict(set)
    for line in path.read_text().splitlines():
        fields = line.replace("{", "").replace("}", "").split()
        module, instance, port, direction, _loads, feedthrough = fields[:6]
        arrival_rise, arrival_fall, required_rise, required_fall = (float(v) for v in fields[6:])
        ports[module][port].append({
            "instance": instance,
            "rise": (arrival_rise, required_rise),
            "fall": (arrival_fall, required_fall),
        })
        directions[module][port] = direction
        if feedthrough == "1":
            feedthroughs[module].add(port)
    return ports, directions, feedthroughs


def stretch(arrival, required, period):
    """Split point that shares the slack of the worst path through a cut in
    proportion to the delay on each side, each side counting a tenth of the
    cycle more for the buffers and wires at its port.

    The point grows with the arrival and shrinks with the delay after the
    cut, so along any path the points of two cuts are at least the logic
    between them apart, and a piece that a path crosses keeps its share of
    the slack. A required time past the period (a negative setup time)
    counts as no delay after the cut."""
    before = max(arrival, 0.0)
    after = max(period - required, 0.0)
    slack = period - before - after
    allowance = period / 10
    return before + slack * (before + allowance) / (before + after + 2 * allowance)


def split(direction, times, period, reset):
    """Split point of one port and edge over every instance, with its margin.

    An input must accept the latest split over its instances and an output
    must meet the earliest, so the budget holds for every instance. A port
    with no timed path through it keeps half the period. The reset tree of
    a piece is built in its layout and has no delay in the block's netlist,
    so the reset input takes the middle of its slack instead."""
    half = period / 2
    if reset:
        timed = [(arrival + required) / 2 for arrival, required in times
                 if finite(arrival) and finite(required)]
    else:
        timed = [stretch(arrival, required, period) for arrival, required in times
                 if finite(arrival) and finite(required)]
    if direction == "input":
        partial = [min(half, required) for arrival, required in times
                   if not finite(arrival) and finite(required)]
        point = max(timed) if timed else max(partial) if partial else half
        margins = [required - point for _, required in times if finite(required)]
    else:
        partial = [max(half, arrival) for arrival, required in times
                   if finite(arrival) and not finite(required)]
        point = min(timed) if timed else min(partial) if partial else half
        margins = [point - arrival for arrival, _ in times if finite(arrival)]
    slacks = [required - arrival for arrival, required in times
              if finite(arrival) and finite(required)]
    return {
        "point": point,
        "timed": bool(timed),
        "margin": min(margins) if margins else math.inf,
        "slack": min(slacks) if slacks else math.inf,
    }


def port_list(ports):
    return "{" + " ".join(sorted(ports)) + "}"


def delay(direction, point, period):
    # Rounded to whole picoseconds towards the tighter budget of each side
    if direction == "input":
        return math.ceil(point)
    return math.ceil(period - math.floor(point))


def write_budget(path, header, budgets, directions, period):
    groups = defaultdict(list)
    for port, edges in budgets.items():
        for edge, result in edges.items():
            command = "set_input_delay" if directions[port] == "input" else "set_output_delay"
            groups[(command, edge, delay(directions[port], result["point"], period))].append(port)
    lines = [header]
    for (command, edge, value), ports in sorted(groups.items()):
        lines.append(f"{command} -max -{edge} {value} -clock clk [get_ports {port_list(ports)}]")
    path.write_text("\n".join(lines) + "\n")


def main():
    table, out_dir, splits_path = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    period, header, expected = float(sys.argv[4]), sys.argv[5], sys.argv[6].split()
    ports, directions, feedthroughs = read_table(table)
    out_dir.mkdir(parents=True, exist_ok=True)
    summary = []
    splits = []
    for module in expected:
        if module not in ports:
            summary.append(f"budgets: {module} MISSING, no instance kept in the netlist, "
                           f"half the period on every port")
            continue
        instances = sorted({entry["instance"] for entries in ports[module].values()
                            for entry in entries})
        budgets = {}
        for port, entries in ports[module].items():
            budgets[port] = {edge: split(directions[module][port],
                                         [entry[edge] for entry in entries], period,
                                         port == RESET_PORT)
                             for edge in EDGES}
        write_budget(out_dir / f"{module}.sdc", header, budgets, directions[module], period)
        for port, edges in sorted(budgets.items()):
            direction = directions[module][port]
            for edge, result in edges.items():
                splits.append(f"{module} {{{port}}} {direction} {edge} "
                              f"{delay(direction, result['point'], period)}")

        results = [(port, edge, result) for port, edges in budgets.items()
                   for edge, result in edges.items()]
        untimed = sorted(port for port, edges in budgets.items()
                         if not any(result["timed"] for result in edges.values()))
        worst = min(results, key=lambda item: item[2]["margin"])
        worst_slack = min(results, key=lambda item: item[2]["slack"])
        tight = sorted({port for port, _, result in results if result["margin"] < TIGHT_MARGIN})
        verdict = "TIGHT" if tight else "ok"
        summary.append(
            f"budgets: {module} {verdict} instances {len(instances)} ports {len(budgets)} "
            f"untimed {len(untimed)} worst margin {worst[2]['margin']:.0f} ps at {worst[0]} "
            f"{worst[1]}, worst block slack {worst_slack[2]['slack']:.0f} ps at "
            f"{worst_slack[0]}")
        for port in tight[:8]:
            edges = budgets[port]
            summary.append(f"budgets: {module}   {directions[module][port]} {port} split "
                           + " ".join(f"{edge} {edges[edge]['point']:.0f} margin "
                                      f"{edges[edge]['margin']:.0f}" for edge in EDGES))
        if len(tight) > 8:
            summary.append(f"budgets: {module}   and {len(tight) - 8} more ports under "
                           f"{TIGHT_MARGIN:.0f} ps")
        if feedthroughs[module]:
            summary.append(f"budgets: {module}   ports wired straight through: "
                           + " ".join(sorted(feedthroughs[module])))
    splits_path.write_text("\n".join(splits) + "\n")
    print("\n".join(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())
