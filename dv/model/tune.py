#!/usr/bin/env python3
"""Record size of the lavfi test frames for Rice start values and step thresholds near the specified ones."""

import argparse
import itertools
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bdn_model import codec  # noqa: E402
from bdn_model.frames import LAVFI_SOURCES, lavfi_frames  # noqa: E402
from bdn_model.tiles import split  # noqa: E402


def frame_tiles(sources, width, height, depth, frames):
    """All tiles of the test frames as (luma tiles, chroma tiles)."""
    luma, chroma = [], []
    for source in sources:
        for y, c in lavfi_frames(source, width, height, depth, frames):
            luma.append(split(y).reshape(-1, codec.TILE_ROWS, codec.TILE_COLS))
            chroma.append(split(c).reshape(-1, codec.TILE_ROWS, codec.TILE_COLS))
    return np.concatenate(luma), np.concatenate(chroma)


def prepare(luma, chroma, depth):
    """Mapped residuals and constant flags, which no Rice parameter changes."""
    return [
        (codec.mapped_residuals(tiles, plane, depth).astype(np.int32), codec.is_constant(tiles, plane))
        for plane, tiles in ((codec.PLANE_LUMA, luma), (codec.PLANE_CHROMA, chroma))
    ]


def totals(prepared, depth, params):
    sectors = 0
    bits = 0
    for mapped, constant in prepared:
        _, record_bits, record_sectors = codec.summary_from_mapped(mapped, constant, depth, params)
        sectors += int(record_sectors.sum())
        bits += int(record_bits.sum())
    return sectors, bits


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__, fromfile_prefix_chars="@")
    parser.add_argument("--width", type=int, default=1920)
    parser.add_argument("--height", type=int, default=1088)
    parser.add_argument("--frames", type=int, default=1, help="frames per source")
    parser.add_argument("--sources", default=",".join(LAVFI_SOURCES))
    args = parser.parse_args(argv)
    sources = args.sources.split(",")

    print(f"lavfi sources {', '.join(sources)}, {args.frames} frames each, {args.width}x{args.height}")
    print(f"{'depth':>5} {'k start':>7} {'down':>6} {'up':>6} {'sectors':>10} {'bits':>12} {'vs spec':>8}")
    for depth in (8, 10):
        luma, chroma = frame_tiles(sources, args.width, args.height, depth, args.frames)
        prepared = prepare(luma, chroma, depth)
        spec = codec.SPEC_PARAMS[depth]
        spec_sectors, _ = totals(prepared, depth, spec)
        starts = range(max(spec.k_start - 1, 0), spec.k_start + 2)
        for k_start, down_max, up_min in itertools.product(starts, (0, 1), (2, 3, 4)):
            params = codec.RiceParams(k_start, down_max, up_min)
            sectors, bits = totals(prepared, depth, params)
            mark = " *" if params == spec else ""
            change = 100.0 * (sectors - spec_sectors) / spec_sectors
            print(f"{depth:>5} {k_start:>7} {'<=' + str(down_max):>6} {'>=' + str(up_min):>6} {sectors:>10} {bits:>12} {change:>+7.2f}%{mark}")
    print("down: quotient sums that lower k, up: sums that raise k, * the specified choice")
    return 0


if __name__ == "__main__":
    sys.exit(main())
