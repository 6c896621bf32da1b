#!/usr/bin/env python3
"""Write compressor and decompressor unit-test vectors from the reference model."""

import argparse
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bdn_model import stimulus  # noqa: E402
from bdn_model.vectorfile import encode_case, write_vectors  # noqa: E402

PLANES = {"luma": (0,), "chroma": (1,), "both": (0, 1)}
DEPTHS = {"8": (8,), "10": (10,), "both": (8, 10)}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__, fromfile_prefix_chars="@")
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--tiles", type=int, default=None, help="tile count (default 200, or 0 extra random tiles for directed)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--depth", choices=DEPTHS, default="both")
    parser.add_argument("--plane", choices=PLANES, default="both")
    parser.add_argument("--source", choices=("ffmpeg", "random", "directed"), default="random")
    args = parser.parse_args(argv)

    depths = DEPTHS[args.depth]
    planes = PLANES[args.plane]
    if args.source == "directed":
        cases = [c for c in stimulus.directed_cases(args.seed, depths) if c.plane in planes]
        cases += stimulus.random_cases(args.tiles or 0, args.seed + 1000, depths, planes)
    elif args.source == "ffmpeg":
        cases = stimulus.lavfi_cases(200 if args.tiles is None else args.tiles, args.seed, depths, planes)
    else:
        cases = stimulus.random_cases(200 if args.tiles is None else args.tiles, args.seed, depths, planes)

    vectors = [encode_case(c) for c in cases]
    write_vectors(args.out, vectors)
    modes = [0, 0, 0, 0]
    for v in vectors:
        modes[v.mode] += 1
    print(f"{args.out}: {len(vectors)} tiles, compressed {modes[1]}, raw {modes[2]}, constant {modes[3]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
