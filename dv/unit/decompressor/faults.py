#!/usr/bin/env python3
"""Fault, concealment and shared-dispatch cases for the decompressor testbench.

Tiles come from the reference model, records are corrupted here on a fixed
seed, and the expected cause and samples come from the model's decode_tile.
The file is the model's vector format with two extra lines per tile:

    D <source 0 ring|1 miss|2 conceal> <shared> <slverr> <ecc word or -1>
    X <cause> <outcome 0 exact|1 concealed|2 decoded then concealed> <verify sectors>

A record whose prefix disagrees with its header but fits a mode on its own is
not logged by the decompressor. It asks the fetch engine for a verify read of
the sectors its prefix implies, given as the last field of the X line (0 when
no verify read is asked for).
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from bdn_model import codec, dram, stimulus  # noqa: E402

CAUSES = {None: 0, "CAUSE_CRC": 1, "CAUSE_LENGTH": 2, "CAUSE_ECC": 5}
EXACT, CONCEALED, PARTIAL = 0, 1, 2
RING, MISS, CONCEAL = 0, 1, 2


def entry(case, header, mode, sectors, words, samples, source=RING, shared=0, slverr=0, ecc=-1, cause=None, outcome=EXACT, verify=0):
    lines = [
        f"T {case.plane} {case.row} {case.col} {1 if case.depth == 10 else 0} {case.tag:02x}",
        f"D {source} {shared} {slverr} {ecc}",
        f"X {CAUSES[cause]} {outcome} {verify}",
        "S " + " ".join(f"{int(x):03x}" for x in np.asarray(samples).reshape(-1)),
        f"H {header:04x} {mode} {sectors}",
    ]
    lines += [f"W {w:032x}" for w in words]
    return "\n".join(lines) + "\n"


def decode(case, header, words, header_checks=True):
    samples, cause = codec.decode_tile(header, words, case.plane, case.row, case.col, case.tag, case.depth, header_checks=header_checks)
    if samples is None:
        return np.zeros((codec.TILE_ROWS, codec.TILE_COLS), dtype=np.int64), cause, CONCEALED
    return samples, cause, (EXACT if cause is None else PARTIAL)


def verify_sectors(case, header, words, header_checks=True):
    """Sectors of the verify read the decompressor asks for, 0 for none."""
    samples, cause = codec.decode_tile(header, words, case.plane, case.row, case.col, case.tag, case.depth, header_checks=header_checks)
    if samples is not None or cause != "CAUSE_LENGTH":
        return 0
    return dram.prefix_sectors(codec.words_to_int(words[:1]), case.depth) or 0


def faulted(case, header, words, source=RING, slverr=0, header_checks=True):
    """Entry of a corrupt record or header, the expected values from the model."""
    samples, cause, outcome = decode(case, header, words, header_checks)
    verify = verify_sectors(case, header, words, header_checks)
    return entry(case, header, *header_fields(header), words, samples, source, 0, slverr, -1, cause, outcome, verify)


def header_fields(header):
    fields = codec.parse_header(header)
    return fields["mode"], fields["sectors"]


def sized(words, sectors):
    """The words a decompressor loads for a header of the given sector count:
    the slot past the record was never written and reads as zero here."""
    return (list(words) + [0] * 12)[: 2 * sectors]


def with_lengths(case, words, lengths):
    record = codec.words_to_int(words)
    for r, length in enumerate(lengths):
        record &= ~(0xFFF << (12 * r))
        record |= (length & 0xFFF) << (12 * r)
    return codec.int_to_words(record, len(words))


def find_tile(rng, case, mode, sectors, tries=4000):
    """A tile of the given position and depth whose record has this mode and sector count."""
    top = (1 << case.depth) - 1
    for attempt in range(tries):
        spread = int(rng.integers(2, top + 1))
        base = int(rng.integers(0, top + 1 - spread))
        if attempt % 2:
            # Flat with a few outliers, for the short records
            samples = np.full((codec.TILE_ROWS, codec.TILE_COLS), base)
            spots = rng.choice(codec.TILE_SAMPLES, size=int(rng.integers(1, 48)), replace=False)
            samples.reshape(-1)[spots] = base + rng.integers(0, spread, spots.size)
        else:
            samples = base + rng.integers(0, spread, (codec.TILE_ROWS, codec.TILE_COLS))
        header, words, m, s = codec.encode_tile(samples, case.plane, case.row, case.col, case.tag, case.depth)
        if (m, s) == (mode, sectors):
            return samples, header, words
    raise RuntimeError(f"no {codec.MODE_NAMES[mode]} tile of {sectors} sectors found")


def directed(rng, depth):
    """Header and prefix faults around the first record check, on fixed tiles."""
    raw = codec.raw_sectors(depth)
    top_sectors = codec.max_compressed_sectors(depth)
    text = []
    col = 0
    # A 10-bit compressed record never fits one sector, because the k walk
    # down from 4 alone takes 52 bits a row
    for sectors in range(1 if depth == 8 else 2, top_sectors + 1):
        col += 1
        case = stimulus.TileCase("verify", col % 2, 3 + col, col, depth, 0x6C, None)
        samples, header, words = find_tile(rng, case, codec.MODE_COMPRESSED, sectors)
        case = stimulus.TileCase("verify", case.plane, case.row, case.col, depth, case.tag, samples)

        # Two flipped sector bits that keep the parity and give another legal count
        for a, b in ((0, 1), (0, 2), (1, 2)):
            other = sectors ^ (1 << a) ^ (1 << b)
            if 1 <= other <= top_sectors:
                flipped = header ^ (1 << (2 + a)) ^ (1 << (2 + b))
                text.append(faulted(case, flipped, sized(words, other)))
                break

        # Two flipped sector bits that keep the parity and give 7 sectors,
        # more than a raw record has. The header manager faults such a
        # header, so only this bench sends one, with the model's record
        # checks alone for the expected values.
        if sectors == 4:
            flipped = header ^ (1 << 2) ^ (1 << 3)
            text.append(faulted(case, flipped, sized(words, 7), header_checks=False))

        # Mode flipped from compressed to raw at the raw sector count
        if sectors == raw:
            text.append(faulted(case, header ^ 0b11, sized(words, raw)))

        # A length bit flipped that moves the record to another sector count
        lengths = codec.prefix_lengths(codec.words_to_int(words))
        for bit in (8, 9, 7, 6):
            moved = list(lengths)
            moved[col % 4] ^= 1 << bit
            if dram.prefix_sectors(codec.words_to_int(with_lengths(case, words[:1], moved)), depth) not in (None, sectors):
                text.append(faulted(case, header, with_lengths(case, words, moved)))
                break

        # Lengths that fit no mode: one below the minimum, a zero among
        # nonzero lengths, and more sectors than a compressed record has
        for bad in ([5] + lengths[1:], [0] + lengths[1:], [codec.TILE_COLS * (codec.UNARY_MAX + depth)] * 4):
            text.append(faulted(case, header, with_lengths(case, words, bad)))

    # A raw record whose header says compressed at the raw sector count. No
    # compressed record has raw lengths, so the prefix disagrees, the tile is
    # concealed before any parse and the raw sectors are read again. The
    # expected values are written out from the record checks here.
    for source, col in ((MISS, 63), (RING, 62)):
        case = stimulus.TileCase("verify", 0, 40, col, depth, 0x6C, None)
        samples, header, words = find_tile(rng, case, codec.MODE_RAW, raw)
        case = stimulus.TileCase("verify", 0, 40, col, depth, 0x6C, samples)
        text.append(entry(case, header ^ 0b11, codec.MODE_COMPRESSED, raw, words, samples, source,
                          cause="CAUSE_LENGTH", outcome=CONCEALED, verify=raw))
    return text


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
    parser.add_argument("--directed", action="store_true", help="add the first-record-check cases")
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
            source = MISS if kind == "miss_flip" else RING
            text.append(faulted(case, header, bad, source, slverr))
        elif kind == "move":
            text.append(faulted(case, header, moved, RING, slverr))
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
            text.append(entry(case, header, mode, sectors, bad, samples, RING, 0, slverr, -1, cause, outcome, verify_sectors(case, header, bad)))
            again = CONCEALED if cause is not None else EXACT
            text.append(entry(case, header, mode, sectors, bad, samples, RING, 1, int(rng.random() < 0.2), -1, None, again))
    if args.directed:
        directed_text = directed(rng, args.depth)
        asks = [t.split("\nX ")[1].split("\n")[0].split()[2] != "0" for t in directed_text]
        counts["directed_verify"] = sum(asks)
        counts["directed_direct"] = len(asks) - sum(asks)
        text += directed_text
    with open(args.out, "w") as out:
        out.writelines(text)
        out.write("E\n")
    print(f"{args.out}: " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))


if __name__ == "__main__":
    main()
