#!/usr/bin/env python3
"""Cycle stimulus and expected results for the header cache bench.

Each cycle line holds an optional header beat from the fetch engine and an
optional lookup with its expected answer. Header checks come from the model,
and the cache (row slots, miss buffer, the fault rules of the interface
document) is modelled here from the unit contract."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bdn_model import codec  # noqa: E402

LOOKUP_ABSENT, LOOKUP_VALID, LOOKUP_FAULTED = 0, 1, 2
CAUSE_NONE = codec.CAUSE_CODES["CAUSE_NONE"]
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
    cause = codec.check_header(header, tag, depth)
    return CAUSE_NONE if cause is None else codec.CAUSE_CODES[cause]


class Cache:
    def __init__(self, width, height, tag, depth):
        self.width, self.tag, self.depth = width, tag, depth
        self.rows = [height, height >> 1]
        self.slots = {}
        self.miss = [None] * MISS_ENTRIES
        self.victim = 0
        self.found = set()
        self.faults = []

    def in_frame(self, plane, row, col):
        return col < self.width and row < self.rows[plane]

    @staticmethod
    def slot(plane, row):
        return 64 + row % 32 if plane else row % 64

    def found_fault(self, plane, row, col, cause):
        """Every fault of a tile in the frame is logged once per job, with the
        first cause found."""
        key = (plane, row, col)
        if self.in_frame(plane, row, col) and key not in self.found:
            self.found.add(key)
            self.faults.append((plane, row, col, cause))

    def arrival(self, plane, row, beat, miss, word):
        error, _, data = word
        if error and not miss:
            for col in range(64):
                self.found_fault(plane, row, col, CAUSE_HEADER_READ)
            return
        for h in range(8):
            col = 8 * beat + h
            if error:
                self.found_fault(plane, row, col, CAUSE_HEADER_READ)
                continue
            code = check((data >> (16 * h)) & 0xFFFF, self.tag, self.depth)
            if code != CAUSE_NONE:
                self.found_fault(plane, row, col, code)

    def beat(self, plane, row, beat, miss, word):
        self.arrival(plane, row, beat, miss, word)
        if not miss:
            slot = self.slot(plane, row)
            held = self.slots.get(slot)
            if held is None or held["row"] != row:
                held = {"row": row, "beats": {}, "failed": False}
                self.slots[slot] = held
            held["beats"][beat] = word
            held["failed"] = held["failed"] or bool(word[0])
            return
        key = (plane, row, beat)
        for entry in self.miss:
            if entry is not None and entry["key"] == key:
                entry["word"] = word
                return
        self.miss[self.victim] = {"key": key, "word": word}
        self.victim = (self.victim + 1) % MISS_ENTRIES

    def lookup(self, plane, row, col):
        beat, h = col >> 3, col & 7
        held = self.slots.get(self.slot(plane, row))
        word, failed = None, False
        if held is not None and held["row"] == row and beat in held["beats"]:
            word, failed = held["beats"][beat], held["failed"]
        else:
            for entry in reversed(self.miss):
                if entry is not None and entry["key"] == (plane, row, beat):
                    word = entry["word"]
                    break
        if word is None:
            return LOOKUP_ABSENT, CAUSE_NONE, None
        error, cause, data = word
        header = (data >> (16 * h)) & 0xFFFF
        if error:
            return LOOKUP_FAULTED, cause, header
        if failed:
            return LOOKUP_FAULTED, CAUSE_HEADER_READ, header
        code = check(header, self.tag, self.depth)
        if code == CAUSE_NONE:
            return LOOKUP_VALID, CAUSE_NONE, header
        return LOOKUP_FAULTED, code, header


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--faults", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--scenario", default="random",
                        choices=["random", "miss_replace", "miss_refetch", "row_sweep",
                                 "row_error"])
    args = parser.parse_args()

    rng = random.Random(args.seed)
    width = 40 if args.scenario in ("random", "row_error") else 64
    height, tag = 70, 0x33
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

    def good_word():
        data = 0
        for h in range(8):
            data |= codec.make_header(codec.MODE_CONSTANT, 1, tag) << (16 * h)
        return (0, CAUSE_NONE, data)

    def bad_tag_word():
        data = 0
        for h in range(8):
            data |= codec.make_header(codec.MODE_CONSTANT, 1, tag ^ (h + 1)) << (16 * h)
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

    def maybe_lookup():
        return random_lookup() if rng.random() < 0.5 else None

    def rows(plane, first, last, miss=False, beats=range(8), word=None):
        for row in range(first, last):
            order = list(beats)
            rng.shuffle(order)
            for beat in order:
                invalid_rate = 0.6 if (plane, row) in hot else 0.0
                data = word(row) if word else beat_word(rng.random() < 0.03, invalid_rate)
                cycle((plane, row, beat, miss, data), maybe_lookup())
                while rng.random() < 0.3:
                    cycle(None, maybe_lookup())
            filled.append((plane, row))

    def quiet(count):
        for _ in range(count):
            cycle()

    def miss_beat(plane, row, beat, word):
        cycle((plane, row, beat, True, word))
        for _ in range(3):
            cycle(None, (plane, row, 8 * beat + rng.randrange(8)))

    if args.scenario == "random":
        # Window rows, then rows that reuse the first slots, then misses
        rows(0, 0, 64)
        rows(1, 0, 32)
        quiet(4000)
        # Back-to-back lookups of rows full of invalid tiles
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
    elif args.scenario == "miss_replace":
        # Six faulted beats through the four-entry miss buffer, so the first
        # two are replaced while their tiles still wait for the fault port
        for index in range(6):
            miss_beat(0, 20 + index, index, bad_tag_word())
        for index in range(6):
            miss_beat(1, 40 + index, 7 - index, beat_word(False))
        quiet(300)
    elif args.scenario == "miss_refetch":
        # One faulted beat, logged, replaced by four clean beats and fetched
        # again with the same content, twice
        faulted = bad_tag_word()
        for _ in range(2):
            miss_beat(0, 30, 2, faulted)
            quiet(200)
            for index in range(4):
                miss_beat(0, 31 + index, 2, good_word())
            quiet(50)
        miss_beat(0, 30, 2, faulted)
        quiet(200)
    elif args.scenario == "row_sweep":
        # Row 5 has every tile faulted, and the window then moves on until
        # rows 64 to 69 take the first six slots over
        def sweep_word(row):
            return bad_tag_word() if row == 5 else good_word()
        rows(0, 0, 64, word=sweep_word)
        rows(1, 0, 32, word=sweep_word)
        rows(0, 64, 70, word=sweep_word)
        for _ in range(300):
            cycle(None, (0, rng.choice([5, 69]), rng.randrange(64)))
    else:
        # A row whose third beat fails, one that times out from its sixth beat
        # on, a failed chroma row and a failed miss beat, each looked up
        # before and after the failure
        def read_row(plane, row, failing):
            for beat in range(8):
                data = (1, CAUSE_HEADER_READ, rng.getrandbits(128)) if beat in failing \
                    else good_word()
                cycle((plane, row, beat, False, data), (plane, row, rng.randrange(64)))
                cycle(None, (plane, row, rng.randrange(8 * (beat + 1))))
            filled.append((plane, row))
        for row in range(0, 12):
            read_row(0, row, {2} if row == 3 else {5, 6, 7} if row == 10 else set())
        for row in range(0, 4):
            read_row(1, row, {0} if row == 2 else set())
        miss_beat(0, 50, 4, (1, CAUSE_HEADER_READ, rng.getrandbits(128)))
        for _ in range(400):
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
