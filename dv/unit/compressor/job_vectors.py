#!/usr/bin/env python3
"""Model vectors grouped into jobs: one depth and one target tag per job, so the
testbench can stream tiles back to back without a job change between them."""

import argparse
import os
import sys

root = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(root, "..", "..", "model"))

from bdn_model import stimulus  # noqa: E402
from bdn_model.vectorfile import encode_case, write_vectors  # noqa: E402


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--source", choices=("random", "directed", "ffmpeg"), default="random")
    parser.add_argument("--tiles", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--depth", choices=("8", "10", "both"), default="both")
    parser.add_argument("--tag", type=lambda text: int(text, 16), default=0x5A)
    args = parser.parse_args(argv)

    depths = (8, 10) if args.depth == "both" else (int(args.depth),)
    if args.source == "directed":
        cases = stimulus.directed_cases(args.seed, depths)
    elif args.source == "ffmpeg":
        cases = stimulus.lavfi_cases(args.tiles, args.seed, depths)
    else:
        cases = stimulus.random_cases(args.tiles, args.seed, depths)

    # One job per depth, the second job with the complemented tag
    vectors = []
    for job, depth in enumerate(depths):
        tag = args.tag ^ (0xFF if job else 0x00)
        for case in cases:
            if case.depth == depth:
                case.tag = tag
                vectors.append(encode_case(case))
    write_vectors(args.out, vectors)
    print(f"{args.out}: {len(vectors)} tiles in {len(depths)} jobs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
