#!/usr/bin/env python3
"""Expected data of a top-level test case from the reference model."""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from bdn_model import codec, corrupt, dram  # noqa: E402
from bdn_model.tiles import split  # noqa: E402

import make_campaign  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
JOB_MODEL = os.path.join(HERE, "..", "model", "job.py")

# Buffer sets in DRAM, 64 GiB apart so that the upper address bits are used.
# Sets 0 and 1 take the written frames, and each preloaded reference has a
# set of its own because all preloads are placed before the first job.
SET_STRIDE = 0x10_0000_0000
SETS = 16
SET_OFFSETS = {"luma_header": 0x0100_0000, "chroma_header": 0x0110_0000, "luma_data": 0x0200_0000, "chroma_data": 0x0300_0000}

TRAFFIC_KEYS = ("write_burst_max", "read_burst_max", "bready_pct", "rready_pct", "wvalid_pct",
                "write_on_exit_pct", "write_off_exit_pct", "read_on_exit_pct", "read_off_exit_pct")
JOB_KEYS = ("luma_sectors", "read_pattern", "reads_first", "read_delay", "read_limit", "single_gap",
            "spread", "repeat_pct", "check_latency_max", "check_latency_p99", "check_read_rate",
            "check_write_rate", "conceal_slverr", "fill_end_quiet", "min_merged")


def set_base(index, name):
    return index * SET_STRIDE + SET_OFFSETS[name]


def job_command(job, previous, folder, seed):
    depth = job.get("depth", 8)
    command = [sys.executable, JOB_MODEL, "--out", folder, "--source", job.get("source", "testsrc2"),
               "--width", str(job.get("width", 256)), "--height", str(job.get("height", 64)),
               "--depth", str(depth), "--seed", str(seed), "--frame-index", str(job.get("frame_index", 0)),
               "--target-tag", str(job["target_tag"]), "--reference-tag", str(job["reference_tag"]),
               "--conceal", ",".join(str(v) for v in job["conceal"])]
    if "reference_index" in job:
        command += ["--reference-index", str(job["reference_index"])]
    if "reference_source" in job:
        command += ["--reference-source", job["reference_source"]]
    for kind, index in (("target", job["target_set"]), ("reference", job["reference_set"])):
        for name in SET_OFFSETS:
            plane, part = name.split("_")
            command += [f"--{kind}-{plane}-{part}", hex(set_base(index, name))]
    command += ["--reads", "all" if job.get("read_pattern", "none") != "none" else "none"]
    return command


def resolve(jobs):
    """Fill in reference settings. A job whose reference is "previous" reads
    the frame that the job before it wrote, at its place in DRAM. Any other
    job has its reference frame preloaded by the model."""
    for index, job in enumerate(jobs):
        depth = job.get("depth", 8)
        job.setdefault("conceal", [1 << (depth - 1)] * 3)
        reference = job.get("reference", "none")
        if reference == "previous":
            before = jobs[index - 1]
            job["reference_index"] = before.get("frame_index", 0)
            job["reference_source"] = before.get("source", "testsrc2")
            job["reference_tag"] = before["target_tag"]
            job["reference_set"] = before["target_set"]
            job["preload"] = False
        else:
            # Even a job that reads nothing gets a valid reference, because
            # the block prefetches its window and logs every bad header
            job.setdefault("reference_tag", 0xA0 + index)
            job.setdefault("reference_set", 2 + index)
            job["preload"] = True
            if reference != "preload":
                job["read_pattern"] = "none"


# Directed write plans. A burst is [plane, row, col, tiles, wait_before,
# strobe_tile, alternate, wait_writes, repair]. strobe_tile is the tile of
# the burst with a missing strobe (-1 for none), alternate takes the tile
# content from the job's second frame, wait_writes holds the address until
# every earlier write is answered, and repair marks the repeat of a rejected
# tile, which may be answered with OKAY or SLVERR.
PLAN_FIELDS = ("plane", "row", "col", "tiles", "wait", "strobe", "alternate", "wait_writes", "repair")


def burst(plane, row, col, tiles, **fields):
    entry = dict(plane=plane, row=row, col=col, tiles=tiles, wait=0, strobe=-1, alternate=0, wait_writes=0,
                 repair=0)
    entry.update(fields)
    return entry


def split_row(rng, plane, row, start, end, limit):
    bursts = []
    col = start
    while col < end:
        tiles = int(rng.integers(1, min(limit, end - col) + 1))
        bursts.append(burst(plane, row, col, tiles))
        col += tiles
    return bursts


def raster_rows(height_rows):
    for pair in range(height_rows // 2):
        yield 0, 2 * pair
        yield 0, 2 * pair + 1
        yield 1, pair


def plain(entry):
    return entry == burst(entry["plane"], entry["row"], entry["col"], entry["tiles"])


def isolate(bursts, plane, row, col, tiles, rng, limit):
    """Rebuild the plain bursts of one row around [col, col + tiles) so that
    one burst covers exactly that range, and return its index. The bursts of
    earlier edits stay, so several edits can share a row. A row without
    earlier edits is split exactly as before."""
    def free(index):
        entry = bursts[index]
        return entry["plane"] == plane and entry["row"] == row and plain(entry)

    touched = [i for i, b in enumerate(bursts) if b["plane"] == plane and b["row"] == row and
               b["col"] < col + tiles and col < b["col"] + b["tiles"]]
    if not touched or not all(free(i) for i in touched) or touched != list(range(touched[0], touched[-1] + 1)):
        raise ValueError(f"tiles {col} to {col + tiles - 1} of plane {plane} row {row} meet an earlier edit")
    first, last = touched[0], touched[-1]
    while first > 0 and free(first - 1):
        first -= 1
    while last + 1 < len(bursts) and free(last + 1):
        last += 1
    start = bursts[first]["col"]
    end = bursts[last]["col"] + bursts[last]["tiles"]
    middle = burst(plane, row, col, tiles)
    rebuilt = split_row(rng, plane, row, start, col, limit) + [middle] + split_row(rng, plane, row, col + tiles, end, limit)
    bursts[first:last + 1] = rebuilt
    return bursts.index(middle)


def containing(bursts, plane, row, col):
    return next(i for i, b in enumerate(bursts)
                if b["plane"] == plane and b["row"] == row and b["col"] <= col < b["col"] + b["tiles"])


def make_plan(job, width_tiles, height_rows, limit, rng):
    bursts = []
    for plane, row in raster_rows(height_rows):
        bursts += split_row(rng, plane, row, 0, width_tiles, limit)
    for edit in job.get("edits", []):
        kind = edit[0]
        if kind == "rewrite":
            plane, row, col = edit[1:4]
            index = containing(bursts, plane, row, col)
            bursts.insert(index + 1, burst(plane, row, col, 1, alternate=1))
        elif kind == "partial":
            plane, row, col = edit[1:4]
            index = isolate(bursts, plane, row, col, 1, rng, limit)
            bursts[index]["strobe"] = 0
            bursts.insert(index + 1, burst(plane, row, col, 1))
        elif kind == "reject":
            plane, row, col, tiles = edit[1:5]
            index = isolate(bursts, plane, row, col, tiles, rng, limit)
            bursts[index]["strobe"] = tiles - 1
        elif kind == "gap":
            last = bursts[-1]
            index = isolate(bursts, last["plane"], last["row"], last["col"] + last["tiles"] - 1, 1, rng, limit)
            bursts[index]["wait"] = edit[1]
        elif kind == "repeat_last":
            last = bursts[-1]
            col = last["col"] + last["tiles"] - 1
            index = isolate(bursts, last["plane"], last["row"], col, 1, rng, limit)
            bursts[index]["strobe"] = 0
            wait = edit[1] if len(edit) > 1 else 0
            bursts.append(burst(last["plane"], last["row"], col, 1, wait=wait, wait_writes=1, repair=1))
        else:
            raise ValueError(f"unknown edit {kind}")
    return bursts


def read_plane(path, rows, cols):
    with open(path) as source:
        return np.array([int(line, 16) for line in source if line.strip()], dtype=np.int64).reshape(rows, cols)


def frame_tiles(folder, width, height):
    luma = read_plane(os.path.join(folder, "frame_luma.hex"), height, width)
    chroma = read_plane(os.path.join(folder, "frame_chroma.hex"), height // 2, width)
    return split(luma), split(chroma)


def expected_image(job, plan, frames, bases, depth, failed):
    """Replay the plan tile by tile. Returns the lines of the expected DRAM
    file: A (byte), I (invalid header), R and X (byte or invalid header,
    depending on whether the repeat of a rejected tile was accepted) and N
    (record writes at a slot)."""
    state = {}
    writes = {}
    for entry in plan:
        for t in range(entry["tiles"]):
            tile = (entry["plane"], entry["row"], entry["col"] + t)
            if entry["strobe"] >= 0:
                state[tile] = ("invalid", None)
                continue
            writes[tile] = writes.get(tile, 0) + 1
            grid = frames[entry["alternate"]][tile[0]]
            header, words, _, _ = codec.encode_tile(grid[tile[1], tile[2]], tile[0], tile[1], tile[2],
                                                    job["target_tag"], depth)
            state[tile] = ("repair" if entry["repair"] else "valid", (header, words))
    for tile in failed:
        state[tile] = ("invalid", None)
    lines = []
    for (plane, row, col), (kind, content) in sorted(state.items()):
        header_addr = dram.header_address(bases[plane], row, col)
        slot = dram.slot_address(bases[plane], row, col)
        if kind == "invalid":
            lines.append(f"I {header_addr:010x} 00")
            continue
        header, words = content
        record = b"".join(int(w).to_bytes(dram.WORD_BYTES, "little") for w in words)
        mark = "R" if kind == "repair" else "A"
        for offset, value in enumerate(header.to_bytes(2, "little")):
            lines.append(f"{mark} {header_addr + offset:010x} {value:02x}")
        for offset, value in enumerate(record):
            lines.append(f"{mark} {slot + offset:010x} {value:02x}")
        if kind == "repair":
            lines.append(f"X {header_addr:010x} 00")
    if job.get("check_write_counts"):
        for (plane, row, col), count in sorted(writes.items()):
            lines.append(f"N {dram.slot_address(bases[plane], row, col):010x} {count:x}")
    return lines


def replace_reads(path, tiles):
    """Give the expected reads of the tiles in tiles (a dict from (plane,
    row, col) to samples) those samples."""
    with open(path) as source:
        lines = source.read().split("\n")
    for index, line in enumerate(lines):
        if line.startswith("R "):
            tile = tuple(int(x) for x in line.split()[1:])
            if tile in tiles:
                lines[index + 1:index + 129] = [f"{int(v):03x}" for v in np.asarray(tiles[tile]).reshape(-1)]
    with open(path, "w") as target:
        target.write("\n".join(lines))


def conceal_reads(path, tiles, conceal, slverr=False):
    """Replace the expected samples of faulted tiles with the concealment
    values. With slverr their reads are marked S, for SLVERR on every beat."""
    with open(path) as source:
        lines = source.read().split("\n")
    out = []
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith("R "):
            plane, row, col = (int(x) for x in line.split()[1:])
            samples = lines[index + 1:index + 129]
            if [plane, row, col] in tiles:
                samples = [f"{int(v):03x}" for v in codec.conceal_tile(plane, conceal).reshape(-1)]
                if slverr:
                    line = f"S {plane} {row} {col}"
            out.append(line)
            out += samples
            index += 129
        else:
            if line:
                out.append(line)
            index += 1
    with open(path, "w") as target:
        target.write("\n".join(out) + "\n")


def rule_address(kind, bases, row, col):
    """DRAM address a rule matches: a record slot (R, W, E), a header row read
    (RH), the header line of a miss header read or a header line write (RM,
    WH)."""
    if kind in ("R", "W", "E", "WT", "WA"):
        return dram.slot_address(bases, row, col)
    if kind == "RH":
        return dram.header_address(bases, row, 0)
    if kind in ("RM", "WH"):
        return dram.header_address(bases, row, col - col % 8)
    raise ValueError(f"unknown rule kind {kind}")


def load_image(path):
    image = dram.DramImage()
    with open(path) as source:
        for line in source:
            fields = line.split()
            if fields:
                image.write(int(fields[1], 16), [int(fields[2], 16)])
    return image


def read_plan(job, width_tiles, height_rows):
    """Explicit read bursts [plane, row, col, tiles, wait_before, wait_idle].
    An entry ["raster", skipped tiles] expands to whole rows in raster order
    around the skipped tiles."""
    plan = []
    for entry in job.get("read_plan", []):
        if entry[0] != "raster":
            plan.append(list(entry) + [0] * (6 - len(entry)))
            continue
        skipped = {tuple(tile) for tile in (entry[1] if len(entry) > 1 else [])}
        for plane, row in raster_rows(height_rows):
            col = 0
            while col < width_tiles:
                if (plane, row, col) in skipped:
                    col += 1
                    continue
                end = col
                while end < width_tiles and (plane, row, end) not in skipped:
                    end += 1
                plan.append([plane, row, col, end - col, 0, 0])
                col = end
    return plan


def directed_lines(job, index, folder, traffic, seed, previous):
    """Case lines of a job's write plan, DRAM fault rules and expected
    faults, and its expected DRAM image when the plan or the rules change it."""
    depth = job.get("depth", 8)
    width, height = job.get("width", 256), job.get("height", 64)
    target_bases = tuple(dram.PlaneBases(set_base(job["target_set"], f"{plane}_header"),
                                         set_base(job["target_set"], f"{plane}_data")) for plane in ("luma", "chroma"))
    reference_bases = tuple(dram.PlaneBases(set_base(job["reference_set"], f"{plane}_header"),
                                            set_base(job["reference_set"], f"{plane}_data"))
                            for plane in ("luma", "chroma"))
    preload_image = None
    if job.get("corrupt"):
        if not job["preload"]:
            raise ValueError("corruptions need a preloaded reference")
        preload_image = load_image(os.path.join(folder, "dram_preload.txt"))
    lines = []
    attempts = {}
    faults = list(job.get("faults", []))
    concealed = [list(tile) for tile in job.get("conceal_tiles", [])]
    for rule in job.get("dram_rules", []):
        plane, row, col = rule["tile"]
        bases = target_bases if rule["kind"][0] == "W" else reference_bases
        address = rule_address(rule["kind"], bases[plane], row, col)
        kind = rule["kind"] if rule["kind"] in ("WT", "WA") else rule["kind"][0]
        lines.append("dram_rule {} {:x} {} {} {}".format(kind, address, rule.get("nth", 1),
                                                        rule.get("resp", 0), rule["latency"]))
        write_timeout = job.get("timeouts", [4000, 4000])[1]
        # DRAM answers a write within eight write timeouts of the job that
        # issued it, or never
        if rule["kind"] == "WA" and rule.get("resp", 0) >= 0 and rule["latency"] >= 8 * write_timeout:
            raise ValueError(f"WA rule latency {rule['latency']} reaches eight write timeouts of {write_timeout}")
        if rule["kind"] in ("W", "WA") and (rule.get("resp", 0) != 0 or rule["latency"] > write_timeout):
            attempts.setdefault((plane, row, col), set()).add(rule.get("nth", 1))
        # A rule with an expected cause faults its tile. A failed header
        # row read faults every tile of the row in the frame, and a failed
        # miss header read every tile of its header line.
        if "expect" in rule:
            columns = [col]
            if rule["kind"] == "RH":
                columns = range(width // 32)
            elif rule["kind"] == "RM":
                columns = range(col - col % 8, min(col - col % 8 + 8, width // 32))
            for column in columns:
                faults.append([plane, row, column, column, rule["expect"], rule.get("recovered", -1)])
                if rule["kind"] in ("R", "RH") or (rule["kind"] == "RM" and column == col):
                    concealed.append([plane, row, column])
    failed = [tile for tile, nths in attempts.items() if {1, 2} <= nths]

    used = set()
    for entry in job.get("corrupt", []):
        # A tile whose record does not allow the corruption gives its place
        # to the next column of the row
        plane, row, col = entry[1:4]
        for step in range(width // 32):
            column = (col + step) % (width // 32)
            if (plane, row, column) in used:
                continue
            try:
                cause = corrupt.apply(preload_image, reference_bases, [entry[0], plane, row, column] + entry[4:],
                                      job["reference_tag"], depth)
                break
            except ValueError:
                continue
        else:
            raise ValueError(f"no tile in row {row} of plane {plane} allows {entry}")
        col = column
        used.add((plane, row, col))
        faults.append([plane, row, col, col, codec.CAUSE_CODES[cause], -1])
        concealed.append([plane, row, col])
    if job.get("corrupt"):
        with open(os.path.join(folder, "dram_preload.txt"), "w") as target:
            target.write("".join(f"A {addr:010x} {byte:02x}\n" for addr, byte in preload_image.written()))

    for fault in faults:
        plane, row, low, high, cause, recovered = fault
        tag = job["target_tag"] if cause >= 9 else job["reference_tag"]
        lines.append(f"fault {plane} {row} {low} {high} {tag} {cause} {recovered}")
    if concealed:
        conceal_reads(os.path.join(folder, "reads_expect.txt"), concealed, job["conceal"],
                      job.get("conceal_slverr", False))
    for entry in read_plan(job, width // 32, height // 4):
        lines.append("rburst " + " ".join(str(int(x)) for x in entry))
    if job.get("reference") == "previous" and previous is not None and previous.get("alternate_tiles"):
        replace_reads(os.path.join(folder, "reads_expect.txt"), previous["alternate_tiles"])
    if "edits" not in job and "dram_rules" not in job:
        return lines

    limit = min(int(traffic.get("write_burst_max", 32)), 16 if depth == 10 else 32)
    rng = np.random.default_rng(seed)
    plan = make_plan(job, width // 32, height // 4, limit, rng)
    frames = [frame_tiles(folder, width, height)]
    if "alternate_index" in job:
        alternate = os.path.join(folder, "alternate")
        command = [sys.executable, JOB_MODEL, "--out", alternate, "--source", job.get("source", "testsrc2"),
                   "--width", str(width), "--height", str(height), "--depth", str(depth), "--seed", str(seed),
                   "--frame-index", str(job["alternate_index"]), "--reads", "none"]
        if subprocess.run(command, check=False).returncode != 0:
            print(f"model failed for the alternate frame of job {index}", file=sys.stderr)
            return None
        frames.append(frame_tiles(alternate, width, height))
        lines += [f"alt_luma {os.path.join(alternate, 'frame_luma.hex')}",
                  f"alt_chroma {os.path.join(alternate, 'frame_chroma.hex')}"]
    for entry in plan:
        lines.append("wburst " + " ".join(str(int(entry[name])) for name in PLAN_FIELDS))
        if entry["strobe"] >= 0:
            col = entry["col"]
            lines.append(f"fault {entry['plane']} {entry['row']} {col} {col + entry['tiles'] - 1} "
                         f"{job['target_tag']} 12 -1")
    image = expected_image(job, plan, frames, target_bases, depth, failed)
    # Tiles whose last good write took the second frame, for the reads of
    # the next job
    last = {}
    for entry in plan:
        if entry["strobe"] < 0:
            for t in range(entry["tiles"]):
                last[(entry["plane"], entry["row"], entry["col"] + t)] = entry["alternate"]
    if len(frames) > 1:
        job["alternate_tiles"] = {tile: frames[1][tile[0]][tile[1], tile[2]] for tile, alt in last.items() if alt}
    with open(os.path.join(folder, "dram_expect_plan.txt"), "w") as target:
        target.write("\n".join(image) + "\n")
    return lines


def read_steps_plan(job, width_tiles, limit):
    """Explicit read bursts from a job's read_steps. A step is ["rows",
    plane, first, last, wait] (whole rows in bursts of at most limit tiles,
    wait cycles before the first), ["raster", wait] (the same for the whole
    frame in raster order), ["tile", plane, row, col, tiles, wait, idle] (one
    burst, idle holding it until every earlier read has returned) or
    ["pause", cycles] (added to the next burst's wait)."""
    bursts = []
    pause = 0
    for step in job.get("read_steps", []):
        kind = step[0]
        if kind == "pause":
            pause += step[1]
        elif kind in ("rows", "raster"):
            if kind == "rows":
                plane, first, last, wait = step[1:5]
                rows = [(plane, row) for row in range(first, last + 1)]
            else:
                wait = step[1]
                rows = list(raster_rows(job.get("height", 64) // 4))
            for plane, row in rows:
                for col in range(0, width_tiles, limit):
                    bursts.append([plane, row, col, min(limit, width_tiles - col), wait + pause, 0])
                    wait = pause = 0
        elif kind == "tile":
            plane, row, col, tiles, wait, idle = step[1:7]
            bursts.append([plane, row, col, tiles, wait + pause, idle])
            pause = 0
        else:
            raise ValueError(f"unknown read step {kind}")
    return [f"rburst {' '.join(str(int(v)) for v in burst)}" for burst in bursts]


def expect_file(job, folder):
    return os.path.join(folder, "dram_expect_plan.txt" if "edits" in job or "dram_rules" in job else "dram_expect.txt")


def tiering_entry(job, index, folder, previous, out):
    """Settings of one job for the tiering check of the read trace."""
    if job["preload"]:
        reference_image = os.path.join(folder, "dram_preload.txt")
    else:
        reference_image = expect_file(previous, os.path.join(out, f"job{index - 1}"))
    faulted = set()
    for plane, row, low, high, cause, _ in job.get("faults", []):
        if cause < 9:
            faulted |= {(plane, row, col) for col in range(low, high + 1)}
    faulted |= {tuple(tile) for tile in job.get("conceal_tiles", [])}
    faulted |= {tuple(rule["tile"]) for rule in job.get("dram_rules", []) if rule["kind"] == "R"}
    # A failed header row read faults every tile of the row in the frame,
    # and a failed miss header read every tile of its header line
    width_tiles = job.get("width", 256) // 32
    for rule in job.get("dram_rules", []):
        plane, row, col = rule["tile"]
        if "expect" in rule and rule["kind"] == "RH":
            faulted |= {(plane, row, column) for column in range(width_tiles)}
        elif "expect" in rule and rule["kind"] == "RM":
            faulted |= {(plane, row, column) for column in range(col - col % 8, min(col - col % 8 + 8, width_tiles))}
    return {
        "index": index,
        "depth": job.get("depth", 8),
        "width_tiles": job.get("width", 256) // 32,
        "height_rows": job.get("height", 64) // 4,
        "window": job.get("window", [16, 4, 8, 2]),
        "luma_sectors": int(job.get("luma_sectors", 5456)),
        "reference_tag": job["reference_tag"],
        "reference_bases": [set_base(job["reference_set"], name) for name in
                            ("luma_header", "chroma_header", "luma_data", "chroma_data")],
        "target_bases": [set_base(job["target_set"], name) for name in
                         ("luma_header", "chroma_header", "luma_data", "chroma_data")],
        "reference_image": reference_image,
        "target_image": expect_file(job, folder),
        "exact_writes": job.get("exact_writes", "edits" not in job and
                                not any(r["kind"] in ("W", "WA") for r in job.get("dram_rules", []))),
        "faulted": sorted(faulted),
        "hit_latency": job.get("check_hit_latency"),
        "settle_expect": job.get("settle_expect", []),
        "verify_limit": job.get("verify_limit", 0),
        "read_timeout": job.get("timeouts", [4000, 4000])[0],
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case description (JSON)")
    parser.add_argument("out", help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    with open(args.case) as source:
        case = json.load(source)
    jobs = case.get("jobs", [])
    resolve(jobs)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    lines = [f"# {case.get('description', '')}"]
    traffic = case.get("traffic", {})
    for key in TRAFFIC_KEYS:
        if key in traffic:
            lines.append(f"{key} {int(traffic[key])}")
    if "dram_latency" in traffic:
        lines.append("dram_latency {} {}".format(*traffic["dram_latency"]))
    if "dram_ready_pct" in traffic:
        lines.append("dram_ready_pct {} {} {}".format(*traffic["dram_ready_pct"]))
    for channel in ("write", "read"):
        for state in ("on", "off"):
            for value, weight in traffic.get(f"{channel}_{state}_gaps", [[0, 1]] if state == "on" else []):
                lines.append(f"{channel}_{state}_gap {int(value)} {float(weight)}")
    lines.append(f"back_to_back {int(case.get('back_to_back', False))}")
    lines.append(f"timeout_cycles {int(case.get('timeout_cycles', 2000000))}")
    if case.get("idle_probe"):
        lines.append("idle_probe 1")
    if "scenario" in case:
        lines.append(f"scenario {case['scenario']}")
        lines += [f"scenario_arg {int(value)}" for value in case.get("scenario_args", [])]
    if "reset" in case:
        lines.append("reset {} {}".format(*case["reset"]))
    if len(jobs) > SETS - 2:
        print(f"{len(jobs)} jobs, at most {SETS - 2} fit the buffer sets", file=sys.stderr)
        return 1
    for index in range(SETS):
        bases = " ".join(f"{set_base(index, name):x}" for name in ("luma_header", "chroma_header", "luma_data", "chroma_data"))
        lines.append(f"set {index} {bases}")
    if "campaign" in case:
        return make_campaign.build(case, out, args.seed, lines)

    tiering_jobs = []
    for index, job in enumerate(jobs):
        folder = os.path.join(out, f"job{index}")
        command = job_command(job, jobs[index - 1] if index else None, folder, args.seed + index)
        result = subprocess.run(command, check=False)
        if result.returncode != 0:
            print(f"model failed for job {index}: {' '.join(command)}", file=sys.stderr)
            return 1
        if job["preload"]:
            lines.append(f"preload {os.path.join(folder, 'dram_preload.txt')}")
        depth = job.get("depth", 8)
        window = job.get("window", [16, 4, 8, 2])
        timeouts = job.get("timeouts", [4000, 4000])
        directed = directed_lines(job, index, folder, traffic, args.seed + index, jobs[index - 1] if index else None)
        if directed is None:
            return 1
        lines += [
            "job",
            f"frame_parity {job.get('frame_parity', index % 2)}",
            f"depth10 {int(depth == 10)}",
            f"width_tiles {job.get('width', 256) // 32}",
            f"height_rows {job.get('height', 64) // 4}",
            f"target_tag {job['target_tag']}",
            f"reference_tag {job['reference_tag']}",
            f"target_set {job['target_set']}",
            f"reference_set {job['reference_set']}",
            "window {} {} {} {}".format(*window),
            "timeouts {} {}".format(*timeouts),
            "conceal {} {} {}".format(*job["conceal"]),
            f"frame_luma {os.path.join(folder, 'frame_luma.hex')}",
            f"frame_chroma {os.path.join(folder, 'frame_chroma.hex')}",
            f"expect {os.path.join(folder, 'dram_expect_plan.txt' if 'edits' in job or 'dram_rules' in job else 'dram_expect.txt')}",
            f"reads {os.path.join(folder, 'reads_expect.txt')}",
        ]
        for key in JOB_KEYS:
            if key in job:
                value = job[key]
                lines.append(f"{key} {int(value) if isinstance(value, bool) else value}")
        lines += directed
        lines += ["fill_end {} {} {} {}".format(*target) for target in job.get("fill_end_reads", [])]
        if "read_steps" in job:
            limit = min(int(traffic.get("read_burst_max", 32)), 16 if depth == 10 else 32)
            lines += read_steps_plan(job, job.get("width", 256) // 32, limit)
        lines.append("end")
        tiering_jobs.append(tiering_entry(job, index, folder, jobs[index - 1] if index else None, out))
    if "expect_stale" in case:
        lines.append(f"expect_stale {int(case['expect_stale'])}")

    with open(os.path.join(out, "case.txt"), "w") as target:
        target.write("\n".join(lines) + "\n")
    counters = bool(case.get("counters", True))
    with open(os.path.join(out, "tiering.json"), "w") as target:
        json.dump({"counters": counters, "read_latency": int(traffic.get("dram_latency", [100, 250])[1]),
                   "jobs": tiering_jobs}, target, indent=1)
    with open(os.path.join(out, "tiering.txt"), "w") as target:
        target.write(f"counters {int(counters)}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
