#!/usr/bin/env python3
"""Fault, concealment and shared-dispatch cases for the decompressor testbench.

Tiles come from the reference model, records are corrupted here on a fixed
seed, and the expected cause and samples come from the model's decode_tile.
The file is the model's vector format with two extra lines per tile:

    D <source 0 ring|1 miss|2 conceal> <shared> <slverr> <ecc word or -1>
    X <cause> <outcome 0 exact|1 concealed|2 decoded then concealed>
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from bdn_model import codec, stimulus  # noqa: E402

CAUSES = {None: 0, "CAUSE_CRC": 1, "CAUSE_LENGTH": 2, "CAUSE_ECC": 5}
EXACT, CONCEALED, PARTIAL = 0, 1, 2
RING, MISS, CONCEAL = 0, 1, 2


def entry(case, header, mode, sectors, words, samples, source=RING, shared=0, slverr=0, ecc=-1, cause=None, outcome=EXACT):
    lines = [
        f"T {case.plane} {case.row} {case.col} {1 if case.depth == 10 else 0} {case.tag:02x}",
        f"D {source} {shared} {slverr} {ecc}",
        f"X {CAUSES[cause]} {outcome}",
        "S " + " ".join(f"{int(x):03x}" for x in np.asarray(samples).reshape(-1)),
        f"H {header:04x} {mode} {sectors}",
    ]
    lines += [f"W {w:032x}" for w in words]
    return "\n".join(lines) + "\n"


def decode(case, header, words):
    samples, cause = codec.decode_tile(header, words, case.plane, case.row, case.col, case.tag, case.depth)
    if samples is None:
        return np.zeros((codec.TILE_ROWS, codec.TILE_COLS), dtype=np.int64), cause, CONCEALED
    return samples, cause, (EXACT if cause is None else PARTIAL)


def flip_bits(rng, words, count):
    total = codec.WORD_BITS * len(words)
    record = codec.words_to_int(words)
    for bit in rng.choice(total, size=count, replace=False):
        record ^= 1 << int(bit)
    return codec.int_to_words(record, len(words))


def move_length(rng, case, words, mode, sectors):
    """Shift bits between two substream lengths and reseal the CRC, so only the
    consumed-length check can find it. Returns None when the move is illegal."""
    if mode != codec.MODE_COMPRESSED:
        return None
    record = codec.words_to_int(words)
    lengths = codec.prefix_lengths(record)
    a, b = rng.choice(4, size=2, replace=False)
    delta = int(rng.integers(1, 6))
    lengths = list(lengths)
    lengths[a] += delta
    lengths[b] -= delta
    top = codec.TILE_COLS * (codec.UNARY_MAX + case.depth)
    if not all(codec.TILE_COLS <= length <= top for length in lengths):
        return None
    for r, length in enumerate(lengths):
        record &= ~(0xFFF << (12 * r))
        record |= length << (12 * r)
    record &= ~(0xFFFF << codec.CRC_LSB)
    seed = codec.crc_seed(case.plane, case.row, case.col, case.tag)
    record |= codec.crc_record(record, sectors, seed) << codec.CRC_LSB
    return codec.int_to_words(record, len(words))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--depth", type=int, choices=(8, 10), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tiles", type=int, default=160)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    cases = stimulus.random_cases(args.tiles, args.seed, (args.depth,), (0, 1))
    counts = {}
    text = []
    for case in cases:
        header, words, mode, sectors = codec.encode_tile(case.samples, case.plane, case.row, case.col, case.tag, case.depth)
        kind = rng.choice(["good", "flip", "move", "ecc", "conceal", "shared", "miss_flip"], p=[0.3, 0.2, 0.15, 0.1, 0.1, 0.1, 0.05])
        slverr = int(rng.random() < 0.2)
        if kind == "move":
            moved = move_length(rng, case, words, mode, sectors)
            kind = "good" if moved is None else kind
        counts[kind] = counts.get(kind, 0) + 1
        if kind == "good":
            source = MISS if rng.random() < 0.3 else RING
            # An ECC flag on a word past the record, in its last quad, must be ignored
            ecc = 2 * sectors if sectors % 2 == 1 and rng.random() < 0.3 else -1
            text.append(entry(case, header, mode, sectors, words, case.samples, source, 0, slverr, ecc))
        elif kind in ("flip", "miss_flip"):
            bad = flip_bits(rng, words, int(rng.integers(1, 4)))
            samples, cause, outcome = decode(case, header, bad)
            source = MISS if kind == "miss_flip" else RING
            text.append(entry(case, header, mode, sectors, bad, samples, source, 0, slverr, -1, cause, outcome))
        elif kind == "move":
            samples, cause, outcome = decode(case, header, moved)
            text.append(entry(case, header, mode, sectors, moved, samples, RING, 0, slverr, -1, cause, outcome))
        elif kind == "ecc":
            ecc = int(rng.integers(0, 2 * sectors))
            text.append(entry(case, header, mode, sectors, words, case.samples, RING, 0, slverr, ecc, "CAUSE_ECC", CONCEALED))
        elif kind == "conceal":
            text.append(entry(case, header, mode, sectors, words, case.samples, CONCEAL, 0, slverr, -1, None, CONCEALED))
        elif rng.random() < 0.25:
            # A concealed tile, then the same tile again as a shared dispatch
            text.append(entry(case, header, mode, sectors, words, case.samples, CONCEAL, 0, slverr, -1, None, CONCEALED))
            text.append(entry(case, header, mode, sectors, words, case.samples, RING, 1, slverr, -1, None, CONCEALED))
        else:
            # A tile, then the same tile again as a shared dispatch
            bad = flip_bits(rng, words, 1) if rng.random() < 0.4 else words
            samples, cause, outcome = decode(case, header, bad)
            text.append(entry(case, header, mode, sectors, bad, samples, RING, 0, slverr, -1, cause, outcome))
            again = CONCEALED if cause is not None else EXACT
            text.append(entry(case, header, mode, sectors, bad, samples, RING, 1, int(rng.random() < 0.2), -1, None, again))
    with open(args.out, "w") as out:
        out.writelines(text)
        out.write("E\n")
    print(f"{args.out}: " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))


if __name__ == "__main__":
    main()
