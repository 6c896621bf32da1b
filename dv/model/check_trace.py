#!/usr/bin/env python3
"""DRAM read trace and counters of a top-level run against the tiering model."""

import argparse
import json
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bdn_model import codec, dram, readtrace, tiering  # noqa: E402


def read_headers(path, bases, width_tiles, heights):
    """Headers of a frame from an expected-image or preload file. A header
    that is listed as invalid reads as zero, and one that depends on whether
    a repeated tile was accepted is None."""
    wanted = {}
    for plane in tiering.PLANES:
        for row in range(heights[plane]):
            for col in range(width_tiles):
                address = dram.header_address(bases[plane], row, col)
                wanted[address] = (plane, row, col, 0)
                wanted[address + 1] = (plane, row, col, 1)
    values = {}
    unknown = set()
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) != 3 or fields[0] == "N":
                continue
            address = int(fields[1], 16)
            if address not in wanted:
                continue
            plane, row, col, half = wanted[address]
            if fields[0] in ("R", "X"):
                unknown.add((plane, row, col))
            elif fields[0] == "I":
                values[(plane, row, col, 0)] = 0
                values[(plane, row, col, 1)] = 0
            else:
                values[(plane, row, col, half)] = int(fields[2], 16)
    headers = {}
    for plane in tiering.PLANES:
        for row in range(heights[plane]):
            for col in range(width_tiles):
                tile = (plane, row, col)
                headers[tile] = None if tile in unknown else \
                    values.get(tile + (0,), 0) | values.get(tile + (1,), 0) << 8
    return headers, unknown


def read_image(path):
    """Bytes of an expected-image or preload file, as the block reads them."""
    image = dram.DramImage()
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) == 3 and fields[0] not in ("N", "R", "X", "I"):
                image.write(int(fields[1], 16), bytes([int(fields[2], 16)]))
    return image


def decode_faults(image, bases, sectors, reference_tag, depth):
    """Tiles whose record the block faults, the verify read length of the
    ones whose prefix disagrees with a valid header, and the tiles whose
    verify read has the header's own length (a raw prefix under a compressed
    header), which the trace cannot tell from a record read."""
    faulted = set()
    verify = {}
    alike = set()
    for tile, count in sectors.items():
        if count is None:
            continue
        plane, row, col = tile
        if dram.logged_cause(image, bases, plane, row, col, reference_tag, depth) is not None:
            faulted.add(tile)
        first = int.from_bytes(image.read(dram.slot_address(bases[plane], row, col), dram.WORD_BYTES), "little")
        implied = dram.prefix_sectors(first, depth)
        header, words = dram.read_record(image, bases[plane], row, col)
        samples, cause = codec.decode_tile(header, words, plane, row, col, reference_tag, depth)
        if implied is None or samples is not None or cause != "CAUSE_LENGTH":
            continue
        if implied != count:
            verify[tile] = implied
        else:
            alike.add(tile)
    return faulted, verify, alike


def load_spec(entry):
    width, height = entry["width_tiles"], entry["height_rows"]
    heights = (height, height // 2)
    reference_bases = [dram.PlaneBases(entry["reference_bases"][p], entry["reference_bases"][2 + p])
                       for p in tiering.PLANES]
    headers, unknown = read_headers(entry["reference_image"], reference_bases, width, heights)
    sectors = tiering.sectors_from_headers(headers, entry["reference_tag"], entry["depth"])
    target_bases = [dram.PlaneBases(entry["target_bases"][p], entry["target_bases"][2 + p]) for p in tiering.PLANES]
    target_headers, _ = read_headers(entry["target_image"], target_bases, width, heights)
    target_sectors = sum(codec.parse_header(h)["sectors"] for h in target_headers.values()
                         if h and codec.parse_header(h)["mode"] != codec.MODE_INVALID)
    faulted = {tuple(tile) for tile in entry["faulted"]} | unknown
    image = read_image(entry["reference_image"])
    decoded, verify, alike = decode_faults(image, reference_bases, sectors, entry["reference_tag"], entry["depth"])
    # Their reads are left unchecked, as those of a listed fault
    faulted |= alike
    return readtrace.JobSpec(entry["index"], entry["depth"], width, height, tuple(entry["window"]),
                             entry["luma_sectors"], tuple(entry["reference_bases"]), tuple(entry["target_bases"]),
                             sectors, target_sectors, entry["exact_writes"], faulted,
                             tuple(entry["hit_latency"]) if entry.get("hit_latency") else None,
                             decode_faulted=decoded, verify=verify,
                             settle_expect=tuple(tuple(tile) for tile in entry.get("settle_expect", [])),
                             verify_limit=entry.get("verify_limit", 0),
                             read_timeout=entry.get("read_timeout"))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="case folder with tiering.json and trace.txt")
    args = parser.parse_args(argv)

    with open(os.path.join(args.folder, "tiering.json")) as source:
        settings = json.load(source)
    path = os.path.join(args.folder, "trace.txt")
    if not os.path.exists(path):
        print(f"FAIL tiering: no trace {path}")
        return 1
    with open(path) as source:
        trace = readtrace.parse_trace(source)
    specs = [load_spec(entry) for entry in settings["jobs"]]
    checker = readtrace.Checker(specs, trace, counters=settings["counters"],
                                read_latency=settings.get("read_latency", 250))
    checker.run()
    for spec in specs:
        # An abort drops a job armed in the shadow, which then never starts
        dropped = spec.index not in trace.armed and any(index < spec.index for index in checker.aborted)
        if spec.index not in trace.done and spec.index not in checker.aborted and not dropped:
            checker.error(f"job {spec.index}: no end in the trace")
    with open(os.path.join(args.folder, "dram_reads.txt"), "w") as target:
        for access in checker.classified:
            target.write(f"{access.cycle} {access.address:010x} {access.beats()} {access.ident} {access.kind} "
                         f"job {access.job} plane {access.plane} row {access.row} col {access.col}\n")
    for note in checker.notes:
        print(f"[tiering] {note}")
    if not settings["counters"]:
        print("[tiering] counters not checked (switched off in the case)")
    for text in checker.errors[:40]:
        print(f"[tiering] ERROR {text}")
    if checker.errors:
        print(f"FAIL tiering: {len(checker.errors)} mismatches with the tiering model")
        return 1
    print(f"PASS tiering: {len(trace.reads)} DRAM reads, {len(trace.codec)} codec reads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
