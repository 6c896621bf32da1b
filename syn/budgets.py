"""Port budgets of the layout pieces from the cut times of syn/budgets.tcl."""

import math
import re
import sys
from collections import defaultdict
from pathlib import Path

EDGES = ("rise", "fall")
RESET_PORT = "rst_n"
TIGHT_ALLOWANCE = 25.0

# Share of the slack left after the allowances that goes to the side before
# each cut. Any fixed share keeps the budgets consistent along every path.
SHARE = 0.5


def finite(value):
    return math.isfinite(value)


def read_table(path):
    """One row per port of every piece instance in each cut set. The times
    are those of the cut's driver, rise then fall, before and after the
    allowances were put on the crossing arcs."""
    rows = []
    for line in path.read_text().splitlines():
        fields = line.replace("{", "").replace("}", "").split()
        cut_set, module, instance, port, direction = fields[:5]
        allowance, cuts = float(fields[5]), int(fields[6])
        before = [float(value) for value in fields[7:11]]
        after = [float(value) for value in fields[11:15]]
        rows.append({
            "set": cut_set,
            "module": module,
            "instance": instance,
            "port": port,
            "direction": direction,
            "allowance": allowance,
            "cuts": cuts,
            "before": {"rise": tuple(before[0:2]), "fall": tuple(before[2:4])},
            "after": {"rise": tuple(after[0:2]), "fall": tuple(after[2:4])},
        })
    return rows


def cut_point(arrival, required, allowance):
    """Budget point of a cut from the times with the allowances in place.

    The side before the cut must be done by the point less the allowance
    and the side after it gets the signal at the point plus the allowance."""
    return arrival + SHARE * (required - arrival) + allowance


def port_list(ports):
    return "{" + " ".join(sorted(ports)) + "}"


def delay(direction, point, period):
    # Rounded to whole picoseconds towards the tighter budget of each side
    if direction == "input":
        return math.ceil(point)
    return math.ceil(period - math.floor(point))


def write_budget(path, header, budgets, untimed, directions, period):
    groups = defaultdict(list)
    for port, edges in budgets.items():
        for edge, point in edges.items():
            command = "set_input_delay" if directions[port] == "input" else "set_output_delay"
            groups[(command, edge, delay(directions[port], point, period))].append(port)
    lines = [header]
    for (command, edge, value), ports in sorted(groups.items()):
        lines.append(f"{command} -max -{edge} {value} -clock clk {{*}}$port_reference "
                     f"[get_ports {port_list(ports)}]")
    inputs = [port for port in untimed if directions[port] == "input"]
    outputs = [port for port in untimed if directions[port] != "input"]
    if inputs:
        lines.append(f"set_false_path -from [get_ports {port_list(inputs)}]")
    if outputs:
        lines.append(f"set_false_path -to [get_ports {port_list(outputs)}]")
    path.write_text("\n".join(lines) + "\n")


def module_budgets(rows):
    """An input takes the latest point over its instances and cut sets and
    an output the earliest, so the budget holds for every instance.

    A port that no timed path of the block crosses is left out of the
    piece's timing, because a path through it inside the piece would be
    timed alone but never in the block."""
    budgets = defaultdict(dict)
    directions = {}
    for row in rows:
        directions[row["port"]] = row["direction"]
        pick = max if row["direction"] == "input" else min
        for edge in EDGES:
            arrival, required = row["after"][edge]
            if not (finite(arrival) and finite(required)):
                continue
            point = cut_point(arrival, required, row["allowance"])
            current = budgets[row["port"]].get(edge)
            budgets[row["port"]][edge] = point if current is None else pick(current, point)
    budgets = {port: edges for port, edges in budgets.items() if edges}
    untimed = sorted(port for port in directions if port not in budgets)
    for port, edges in budgets.items():
        for edge, other in zip(EDGES, reversed(EDGES)):
            if edge not in edges:
                edges[edge] = edges[other]
    return budgets, untimed, directions


def summarize(module, rows, budgets, untimed):
    instances = sorted({row["instance"] for row in rows})
    timed = defaultdict(bool)
    allowance = {}
    slack = {}
    for row in rows:
        port = row["port"]
        row_timed = False
        for edge in EDGES:
            arrival, required = row["before"][edge]
            if finite(arrival) and finite(required):
                row_timed = True
                slack[port] = min(slack.get(port, math.inf), required - arrival)
        timed[port] |= row_timed
        if row_timed and port != RESET_PORT:
            allowance[port] = min(allowance.get(port, math.inf), row["allowance"])
    lines = []
    if not allowance:
        lines.append(f"budgets: {module} ok instances {len(instances)} ports {len(timed)} "
                     f"untimed {len(untimed)}, no timed port")
        return lines
    smallest = min(allowance, key=lambda port: (allowance[port], port))
    worst = min(slack, key=lambda port: (slack[port], port))
    tight = sorted(port for port, value in allowance.items() if value < TIGHT_ALLOWANCE)
    verdict = "TIGHT" if tight else "ok"
    lines.append(
        f"budgets: {module} {verdict} instances {len(instances)} ports {len(timed)} "
        f"untimed {len(untimed)} smallest allowance {allowance[smallest]:.1f} ps at {smallest}, "
        f"worst block slack {slack[worst]:.0f} ps at {worst}")
    for port in sorted(tight, key=lambda port: (allowance[port], port))[:8]:
        lines.append(f"budgets: {module}   allowance {allowance[port]:.1f} ps at {port}, "
                     f"block slack {slack[port]:.0f} ps")
    if len(tight) > 8:
        lines.append(f"budgets: {module}   and {len(tight) - 8} more ports under "
                     f"{TIGHT_ALLOWANCE:.0f} ps")
    return lines


MODULE = re.compile(r"^module\s+\\?(\S+)\s*\(", re.M)
INSTANCE = re.compile(r"^\s*\\?(\S+)\s+\\?\S+\s*\(", re.M)


def split_netlist(netlist, cells_path, out_dir):
    """Writes each piece's module with every module below it, one file per
    piece instance, and a tab-separated list of the checks to run."""
    text = netlist.read_text()
    bodies = {}
    starts = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
    for start, name in starts:
        end = text.index("endmodule", start) + len("endmodule")
        bodies[name] = text[start:end]
    out_dir.mkdir(parents=True, exist_ok=True)
    plan = []
    for number, line in enumerate(cells_path.read_text().splitlines()):
        module, cell, instance = line.replace("{", "").replace("}", "").split()
        wanted = [cell]
        kept = []
        while wanted:
            name = wanted.pop()
            if name in kept or name not in bodies:
                continue
            kept.append(name)
            wanted.extend(child for child in INSTANCE.findall(bodies[name])
                          if child in bodies and child not in kept)
        path = out_dir / f"{number}.v"
        path.write_text("\n\n".join(bodies[name] for name in reversed(kept)) + "\n")
        plan.append(f"{module}\t{cell}\t{instance}\t{path}")
    print("\n".join(plan))
    return 0


def main():
    if sys.argv[1] == "netlist":
        return split_netlist(Path(sys.argv[2]), Path(sys.argv[3]), Path(sys.argv[4]))
    table, out_dir, splits_path = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    period, header, expected = float(sys.argv[4]), sys.argv[5], sys.argv[6].split()
    rows = read_table(table)
    by_module = defaultdict(list)
    for row in rows:
        by_module[row["module"]].append(row)
    out_dir.mkdir(parents=True, exist_ok=True)
    summary = []
    splits = []
    for module in expected:
        if module not in by_module:
            summary.append(f"budgets: {module} MISSING, no instance kept in the netlist, "
                           f"half the period on every port")
            continue
        module_rows = by_module[module]
        budgets, untimed, directions = module_budgets(module_rows)
        write_budget(out_dir / f"{module}.sdc", header, budgets, untimed, directions, period)
        for port, edges in sorted(budgets.items()):
            for edge, point in edges.items():
                splits.append(f"{module} {{{port}}} {directions[port]} {edge} "
                              f"{delay(directions[port], point, period)}")
        summary.extend(summarize(module, module_rows, budgets, untimed))
    splits_path.write_text("\n".join(splits) + "\n")
    print("\n".join(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())
