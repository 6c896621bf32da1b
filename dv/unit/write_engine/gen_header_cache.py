#!/usr/bin/env python3
"""Cycle stimulus and expected results for the header cache bench.

Each cycle line holds an optional header beat from the fetch engine and an
optional lookup with its expected answer. Header checks come from the model;
the cache itself (row slots, miss buffer, logging once) is modelled here from
the unit contract."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bdn_model import codec  # noqa: E402

LOOKUP_ABSENT, LOOKUP_VALID, LOOKUP_FAULTED = 0, 1, 2
CAUSE_NONE = codec.CAUSE_CODES["CAUSE_NONE"]
CAUSE_HEADER = codec.CAUSE_CODES["CAUSE_HEADER"]
CAUSE_HEADER_READ = codec.CAUSE_CODES["CAUSE_HEADER_READ"]
MISS_ENTRIES = 4


def parity_fix(header):
    header &= 0x7FFF
    return header | ((bin(header).count("1") & 1) << 15)


def make_header(rng, tag, depth, invalid_rate=0.0):
    if rng.random() < invalid_rate:
        return codec.make_header(codec.MODE_INVALID, 0, tag)
    raw = codec.raw_sectors(depth)
    mode = rng.choice([codec.MODE_COMPRESSED, codec.MODE_RAW, codec.MODE_CONSTANT])
    sectors = {codec.MODE_COMPRESSED: rng.randint(1, codec.max_compressed_sectors(depth)),
               codec.MODE_RAW: raw, codec.MODE_CONSTANT: 1}[mode]
    header = codec.make_header(mode, sectors, tag)
    pick = rng.random()
    if pick < 0.05:
        header ^= 1 << rng.randrange(16)
    elif pick < 0.10:
        header = codec.make_header(mode, sectors, tag ^ rng.randint(1, 255))
    elif pick < 0.15:
        header = codec.make_header(codec.MODE_INVALID, 0, tag)
    elif pick < 0.18:
        header = 0
    elif pick < 0.21:
        header = parity_fix((header & ~0x1C) | (rng.choice([0, 7]) << 2))
    elif pick < 0.23:
        header = parity_fix(header | (rng.randint(1, 3) << 13))
    return header


def check(header, tag, depth):
    """(cause code, logged on arrival) of one header."""
    cause = codec.check_header(header, tag, depth)
    if cause is None:
        return CAUSE_NONE, False
    h = codec.parse_header(header)
    parity_ok = bin(header & 0xFFFF).count("1") % 2 == 0
    invalid_only = parity_ok and h["reserved"] == 0 and h["mode"] == codec.MODE_INVALID
    return codec.CAUSE_CODES[cause], not invalid_only


class Cache:
    def __init__(self, width, height, tag, depth):
        self.width, self.tag, self.depth = width, tag, depth
        self.rows = [height, height >> 1]
        self.slots = {}
        self.miss = [None] * MISS_ENTRIES
        self.victim = 0
        self.faults = []

    def in_frame(self, plane, row, col):
        return col < self.width and row < self.rows[plane]

    @staticmethod
    def slot(plane, row):
        return 64 + row % 32 if plane else row % 64

    def log_arrival(self, plane, row, beat, word):
        error, cause, data = word
        for h in range(8):
            col = 8 * beat + h
            if not self.in_frame(plane, row, col):
                continue
            header = (data >> (16 * h)) & 0xFFFF
            code, arrival = check(header, self.tag, self.depth)
            if error:
                self.faults.append((plane, row, col, cause))
            elif arrival:
                self.faults.append((plane, row, col, code))

    def beat(self, plane, row, beat, miss, word):
        if not miss:
            slot = self.slot(plane, row)
            held = self.slots.get(slot)
            if held is None or held["row"] != row:
                held = {"row": row, "beats": {}, "logged": {}}
                self.slots[slot] = held
            held["beats"][beat] = word
            held["logged"].setdefault(beat, set())
            self.log_arrival(plane, row, beat, word)
            return
        key = (plane, row, beat)
        for entry in self.miss:
            if entry is not None and entry["key"] == key:
                if entry["word"] != word:
                    entry["word"] = word
                    entry["logged"] = set()
                    self.log_arrival(plane, row, beat, word)
                return
        self.miss[self.victim] = {"key": key, "word": word, "logged": set()}
        self.victim = (self.victim + 1) % MISS_ENTRIES
        self.log_arrival(plane, row, beat, word)

    def lookup(self, plane, row, col):
        beat, h = col >> 3, col & 7
        held = self.slots.get(self.slot(plane, row))
        place = None
        if held is not None and held["row"] == row and beat in held["beats"]:
            word, place = held["beats"][beat], held["logged"][beat]
        else:
            for entry in reversed(self.miss):
                if entry is not None and entry["key"] == (plane, row, beat):
                    word, place = entry["word"], entry["logged"]
                    break
        if place is None:
            return LOOKUP_ABSENT, CAUSE_NONE, None
        error, cause, data = word
        header = (data >> (16 * h)) & 0xFFFF
        if error:
            return LOOKUP_FAULTED, cause, header
        code, arrival = check(header, self.tag, self.depth)
        if code == CAUSE_NONE:
            return LOOKUP_VALID, CAUSE_NONE, header
        if not arrival and self.in_frame(plane, row, col) and h not in place:
            place.add(h)
            self.faults.append((plane, row, col, CAUSE_HEADER))
        return LOOKUP_FAULTED, code, header


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--faults", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--depth", type=int, default=8)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    width, height, tag = 40, 70, 0x33
    cache = Cache(width, height, tag, args.depth)
    cycles = []
    filled = []

    hot = [(0, 5), (0, 6), (1, 3)]

    def beat_word(error, invalid_rate=0.0):
        if error:
            return (1, CAUSE_HEADER_READ, rng.getrandbits(128))
        data = 0
        for h in range(8):
            data |= make_header(rng, tag, args.depth, invalid_rate) << (16 * h)
        return (0, CAUSE_NONE, data)

    def cycle(beat=None, lookup=None):
        answer = cache.lookup(*lookup) if lookup else None
        if beat:
            cache.beat(*beat)
        cycles.append((beat, lookup, answer))

    def random_lookup():
        if filled and rng.random() < 0.85:
            plane, row = rng.choice(filled)
        else:
            plane = rng.randint(0, 1)
            row = rng.randrange(cache.rows[plane] + 8)
        return (plane, row, rng.randrange(64))

    def rows(plane, first, last, miss=False, beats=range(8)):
        for row in range(first, last):
            order = list(beats)
            rng.shuffle(order)
            for beat in order:
                lookup = random_lookup() if rng.random() < 0.5 else None
                invalid_rate = 0.6 if (plane, row) in hot else 0.0
                cycle((plane, row, beat, miss, beat_word(rng.random() < 0.03, invalid_rate)), lookup)
                while rng.random() < 0.3:
                    cycle(None, random_lookup() if rng.random() < 0.5 else None)
            filled.append((plane, row))

    def quiet(count):
        for _ in range(count):
            cycle()

    # Window rows, then rows that reuse the first slots, then misses
    rows(0, 0, 64)
    rows(1, 0, 32)
    quiet(4000)
    # Back-to-back lookups of rows full of invalid tiles, so that logged
    # words of one slot meet in flight
    for _ in range(400):
        plane, row = rng.choice(hot) if rng.random() < 0.3 else hot[0]
        cycle(None, (plane, row, rng.randrange(width)))
    rows(0, 64, 70)
    rows(1, 32, 35)
    for _ in range(200):
        plane, row = rng.choice([(0, 64), (0, 65), (1, 32)])
        cycle(None, (plane, row, rng.randrange(64)))
    quiet(200)
    for _ in range(12):
        plane = rng.randint(0, 1)
        row = rng.randrange(6) if plane == 0 else rng.randrange(3)
        beat = rng.randrange(8)
        rows(plane, row, row + 1, miss=True, beats=[beat])
        for _ in range(6):
            cycle(None, (plane, row, 8 * beat + rng.randrange(8)))
    for _ in range(800):
        cycle(None, random_lookup())

    with open(args.out, "w") as out:
        out.write(f"{width} {height} {tag:02x} {1 if args.depth == 10 else 0}\n")
        for beat, lookup, answer in cycles:
            if beat:
                plane, row, index, miss, (error, cause, data) = beat
                fields = f"1 {plane} {row} {index} {int(miss)} {error} {cause} {data:032x}"
            else:
                fields = "0 0 0 0 0 0 0 " + "0" * 32
            if lookup:
                status, cause, header = answer
                fields += f" 1 {lookup[0]} {lookup[1]} {lookup[2]} {status} {cause} {header or 0:04x}"
            else:
                fields += " 0 0 0 0 0 0 0000"
            out.write(fields + "\n")
    with open(args.faults, "w") as out:
        for plane, row, col, cause in cache.faults:
            out.write(f"{plane} {row} {col} {cause}\n")


if __name__ == "__main__":
    main()
