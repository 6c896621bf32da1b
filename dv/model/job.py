#!/usr/bin/env python3
"""Input frame, expected DRAM image and expected read data of one job for the top-level testbench."""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bdn_model import codec, dram  # noqa: E402
from bdn_model.frames import make_frames  # noqa: E402

PLANE_NAMES = ("luma", "chroma")


def address(text):
    value = int(text, 0)
    dram.check_base(value)
    return value


def byte_value(text):
    value = int(text, 0)
    if not 0 <= value <= 0xFF:
        raise argparse.ArgumentTypeError(f"{text} is not an 8-bit tag")
    return value


def parse_args(argv):
    parser = argparse.ArgumentParser(description=__doc__, fromfile_prefix_chars="@")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--source", default="testsrc2", help="lavfi source name, or synthetic for the NumPy generator")
    parser.add_argument("--reference-source", default=None, help="source of the reference frame (default --source)")
    parser.add_argument("--width", type=int, default=256)
    parser.add_argument("--height", type=int, default=64)
    parser.add_argument("--depth", type=int, choices=(8, 10), default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frame-index", type=int, default=0, help="frame of the source the codec writes")
    parser.add_argument("--reference-index", type=int, default=None, help="frame of the source preloaded as reference (default frame index + 1)")
    parser.add_argument("--target-tag", type=byte_value, default=0x02)
    parser.add_argument("--reference-tag", type=byte_value, default=0x01)
    parser.add_argument("--target-luma-header", type=address, default=0x01000000)
    parser.add_argument("--target-luma-data", type=address, default=0x02000000)
    parser.add_argument("--target-chroma-header", type=address, default=0x01100000)
    parser.add_argument("--target-chroma-data", type=address, default=0x03000000)
    parser.add_argument("--reference-luma-header", type=address, default=0x04000000)
    parser.add_argument("--reference-luma-data", type=address, default=0x05000000)
    parser.add_argument("--reference-chroma-header", type=address, default=0x04100000)
    parser.add_argument("--reference-chroma-data", type=address, default=0x06000000)
    parser.add_argument("--conceal", default=None, help="Y,Cb,Cr concealment values (default mid-scale)")
    parser.add_argument("--reads", default="all", help="all, none, random:N, or a file of 'R plane row col' lines")
    parser.add_argument("--corrupt", type=int, default=0, help="reference tiles given 1 to 3 flipped record bits")
    return parser.parse_args(argv)


def write_frame_hex(path, plane_samples):
    with open(path, "w") as out:
        out.write("".join(f"{int(v):03x}\n" for v in np.asarray(plane_samples).reshape(-1)))


def write_image(path, image):
    with open(path, "w") as out:
        out.write("".join(f"A {addr:010x} {byte:02x}\n" for addr, byte in image.written()))


def read_list(spec, tile_rows, tile_cols, rng):
    """Tile reads (plane, row, col) in request order."""
    everything = [(plane, row, col) for plane in (0, 1) for row in range(tile_rows[plane]) for col in range(tile_cols)]
    if spec == "all":
        return everything
    if spec == "none":
        return []
    if spec.startswith("random:"):
        count = int(spec.split(":", 1)[1])
        return [everything[i] for i in rng.integers(0, len(everything), count)]
    reads = []
    with open(spec) as source:
        for line in source:
            fields = line.split()
            if not fields:
                continue
            if fields[0] != "R" or len(fields) != 4:
                raise ValueError(f"{spec}: bad read line {line.strip()!r}")
            reads.append(tuple(int(x) for x in fields[1:]))
    return reads


def corrupt_records(image, bases, tile_rows, tile_cols, count, rng):
    """Flip 1 to 3 bits in the record sectors of count distinct tiles."""
    chosen = set()
    tiles = [(plane, row, col) for plane in (0, 1) for row in range(tile_rows[plane]) for col in range(tile_cols)]
    for index in rng.permutation(len(tiles))[:count]:
        plane, row, col = tiles[index]
        header, words = dram.read_record(image, bases[plane], row, col)
        record_bytes = len(words) * dram.WORD_BYTES
        base = dram.slot_address(bases[plane], row, col)
        for bit in rng.choice(record_bytes * 8, size=int(rng.integers(1, 4)), replace=False):
            offset = int(bit) // 8
            value = image.read(base + offset, 1)[0] ^ (1 << (int(bit) % 8))
            image.write(base + offset, [value])
        chosen.add((plane, row, col))
    return chosen


def main(argv=None):
    args = parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    middle = 1 << (args.depth - 1)
    conceal = [int(x, 0) for x in args.conceal.split(",")] if args.conceal else [middle] * 3
    if len(conceal) != 3 or max(conceal) >= (1 << args.depth) or min(conceal) < 0:
        raise SystemExit(f"--conceal needs three values below {1 << args.depth}")
    reference_index = args.frame_index + 1 if args.reference_index is None else args.reference_index

    # Frames
    luma, chroma = make_frames(args.source, args.width, args.height, args.depth, 1, args.frame_index, args.seed)[0]
    reference_luma, reference_chroma = make_frames(
        args.reference_source or args.source, args.width, args.height, args.depth, 1, reference_index, args.seed
    )[0]
    write_frame_hex(os.path.join(args.out, "frame_luma.hex"), luma)
    write_frame_hex(os.path.join(args.out, "frame_chroma.hex"), chroma)

    # Target image the block must write
    target_bases = (
        dram.PlaneBases(args.target_luma_header, args.target_luma_data),
        dram.PlaneBases(args.target_chroma_header, args.target_chroma_data),
    )
    target = dram.DramImage()
    written = dram.write_frame(target, target_bases, luma, chroma, args.depth, args.target_tag)
    write_image(os.path.join(args.out, "dram_expect.txt"), target)

    # Reference image and expected reads
    reference_bases = (
        dram.PlaneBases(args.reference_luma_header, args.reference_luma_data),
        dram.PlaneBases(args.reference_chroma_header, args.reference_chroma_data),
    )
    reference = dram.DramImage()
    dram.write_frame(reference, reference_bases, reference_luma, reference_chroma, args.depth, args.reference_tag)
    tile_rows = (args.height // codec.TILE_ROWS, args.height // 2 // codec.TILE_ROWS)
    tile_cols = args.width // codec.TILE_COLS
    corrupted = corrupt_records(reference, reference_bases, tile_rows, tile_cols, args.corrupt, rng)
    write_image(os.path.join(args.out, "dram_preload.txt"), reference)

    reads = read_list(args.reads, tile_rows, tile_cols, rng)
    results = dram.expected_reads(reference, reference_bases, reads, args.reference_tag, args.depth, conceal)
    with open(os.path.join(args.out, "reads_expect.txt"), "w") as out:
        for (plane, row, col), (samples, _) in zip(reads, results):
            out.write(f"R {plane} {row} {col}\n")
            out.write("".join(f"{int(v):03x}\n" for v in samples.reshape(-1)))

    # Summary
    modes = [0, 0, 0, 0]
    sectors = 0
    for plane_written in written:
        for _, _, _, mode, count in plane_written:
            modes[mode] += 1
            sectors += count
    faults = sum(1 for _, cause in results if cause)
    missed = []
    for plane, row, col in sorted(corrupted):
        header, words = dram.read_record(reference, reference_bases[plane], row, col)
        if codec.decode_tile(header, words, plane, row, col, args.reference_tag, args.depth)[1] is None:
            missed.append((plane, row, col))
            print(f"undetected corruption: plane {plane} row {row} col {col}")
    print(
        f"{args.out}: {args.width}x{args.height} {args.depth}-bit, target tiles compressed {modes[1]} raw {modes[2]} "
        f"constant {modes[3]}, {sectors} sectors, {len(reads)} reads, {faults} concealed, "
        f"{len(corrupted)} corrupted, {len(missed)} corruptions undetected"
    )
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
