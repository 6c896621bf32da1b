#!/usr/bin/env python3
"""Writes dv/tests/cases/miss_lines.json: python3 dv/scripts/make_miss_lines.py <case.json>"""

import argparse
import json

WIDTH_TILES = 16

# Distinct rows far below a 16-row luma and an 8-row chroma window
LUMA_ROWS = [20 + (7 * k) % 44 for k in range(24)]
CHROMA_ROWS = [10 + (5 * k) % 22 for k in range(24)]

# Miss header responses of each run of twelve misses, the earliest issued
# answered last, so that the lines arrive within a few cycles
BUNCH = 12
BUNCH_LATENCY = 250

SLOW_FILL_LATENCY = 1800


def below(shift):
    # A hit in row 0 of both windows closes every group, which clears both
    # counts of reads below before the fourth one could move a window
    plan = []
    for group in range(len(LUMA_ROWS) // 3):
        for k in range(3):
            row = LUMA_ROWS[3 * group + k]
            plan.append([0, row, (5 * row + shift) % WIDTH_TILES, 1, 0, 0])
        for k in range(3):
            row = CHROMA_ROWS[(3 * group + k) % len(CHROMA_ROWS)]
            plan.append([1, row, (7 * row + 3 * group + shift) % WIDTH_TILES, 1, 0, 0])
        plan.append([0, 0, group % WIDTH_TILES, 1, 0, 0])
        plan.append([1, 0, group % WIDTH_TILES, 1, 0, 0])
    return plan


def above(shift):
    # Four reads of luma row 48 move the window to row 47, and reads of the
    # rows it has left never move it again
    plan = [[0, 48, col, 1, 0, 0] for col in range(4)]
    for row in range(0, 46, 2):
        plan.append([0, row, (3 * row + shift) % WIDTH_TILES, 1, 0, 0])
        plan.append([0, row + 1, (3 * row + 8 + shift) % WIDTH_TILES, 1, 0, 0])
    return plan


def bunched(plan):
    misses = [entry for entry in plan if entry[1] != 0]
    return [{"kind": "RM", "tile": [plane, row, col], "latency": BUNCH_LATENCY - k % BUNCH}
            for k, (plane, row, col, _, _, _) in enumerate(misses)]


def slow_fills():
    # The first fills of luma rows 0 and 1 and chroma row 0 hold every tracker
    return [{"kind": "R", "tile": [plane, row, col], "latency": SLOW_FILL_LATENCY}
            for plane, rows in ((0, range(2)), (1, range(1))) for row in rows for col in range(WIDTH_TILES)]


def job(source, depth, reference_index, target_tag, reference_tag, target_set, shift, window, pause, rules):
    plan = below(shift)
    return {
        "source": source, "width": 32 * WIDTH_TILES, "height": 256, "depth": depth, "frame_index": 0,
        "target_tag": target_tag, "target_set": target_set, "reference": "preload",
        "reference_index": reference_index, "reference_tag": reference_tag,
        "window": window, "read_pattern": "plan",
        "read_plan": [[0, 0, 0, 1, pause, 1]] + plan + above(shift),
        "dram_rules": rules(plan),
    }


def case():
    traffic = {
        "write_burst_max": 32, "read_burst_max": 32, "bready_pct": 90, "rready_pct": 100, "wvalid_pct": 90,
        "dram_latency": [200, 250], "dram_ready_pct": [85, 90, 85],
        "write_on_gaps": [[0, 8], [1, 3], [2, 2], [4, 1], [8, 1]],
        "write_off_gaps": [[16, 2], [32, 2], [64, 1], [128, 1]],
        "write_on_exit_pct": 15, "write_off_exit_pct": 40,
        "read_on_gaps": [[0, 1]], "read_off_gaps": [[0, 1]], "read_on_exit_pct": 0, "read_off_exit_pct": 100,
    }
    return {
        "description": "Single-tile reads back to back on distinct header lines far below the windows, in groups "
                       "of three luma and three chroma misses closed by a hit in each window, then on the luma rows "
                       "the luma window has left, with DRAM latency 200 to 250 cycles. At 8 bits with the "
                       "prefetcher idle and the miss header lines of each twelve misses answered together, at 10 "
                       "bits while slow first fills hold every tracker. Written by dv/scripts/make_miss_lines.py",
        "traffic": traffic,
        "timeout_cycles": 400000,
        "jobs": [job("testsrc2", 8, 5, 1, 72, 0, 0, [4, 1, 2, 1], 3000, bunched),
                 job("mandelbrot", 10, 6, 2, 90, 1, 5, [16, 1, 8, 1], 0, lambda plan: slow_fills())],
    }


def dump(value, indent=0):
    """JSON with one read burst or gap pair per line."""
    pad = " " * indent
    if isinstance(value, dict):
        items = [f"{pad}  {json.dumps(key)}: {dump(item, indent + 2).lstrip()}" for key, item in value.items()]
        return pad + "{\n" + ",\n".join(items) + "\n" + pad + "}"
    if isinstance(value, list) and value and isinstance(value[0], dict):
        return pad + "[\n" + ",\n".join(dump(item, indent + 2) for item in value) + "\n" + pad + "]"
    if isinstance(value, list) and value and isinstance(value[0], list):
        return pad + "[\n" + ",\n".join(pad + "  " + json.dumps(item) for item in value) + "\n" + pad + "]"
    return pad + json.dumps(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="case file to write")
    args = parser.parse_args()
    with open(args.out, "w") as target:
        target.write(dump(case()) + "\n")


if __name__ == "__main__":
    main()
