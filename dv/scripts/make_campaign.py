#!/usr/bin/env python3
"""Fault campaign and detection cases for the top-level testbench."""

import json
import multiprocessing
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from bdn_model import codec, dram  # noqa: E402
from bdn_model.frames import make_frames  # noqa: E402
from bdn_model.tiles import split  # noqa: E402

CAUSE = codec.CAUSE_CODES
SET_STRIDE = 0x10_0000_0000
SET_OFFSETS = (0x0100_0000, 0x0110_0000, 0x0200_0000, 0x0300_0000)
TARGET_SETS = 2
REFERENCE_SETS = 14
DROP = -1

# Fault kinds and their weights in the campaign. Reference kinds act on the
# job's reference frame, target kinds on the frame the job writes.
READ_KINDS = {
    "record_flip": 20, "header_flip": 12, "header_corrupt": 8, "read_error": 8, "read_drop": 6,
    "read_late": 6, "header_row": 3, "verify_fail": 5, "ecc_double": 10,
}
WRITE_KINDS = {
    "write_error": 6, "write_drop": 4, "write_late": 3, "write_fail": 4, "header_write_error": 2,
    "header_write_drop": 1, "header_write_fail": 1,
}


def set_bases(index):
    return [index * SET_STRIDE + offset for offset in SET_OFFSETS]


def plane_bases(bases):
    return (dram.PlaneBases(bases[0], bases[2]), dram.PlaneBases(bases[1], bases[3]))


_frames = {}


def frame(source, index, width, height, depth, seed):
    key = (source, index, width, height, depth)
    if key not in _frames:
        _frames[key] = make_frames(source, width, height, depth, 1, index, seed)[0]
    return _frames[key]


def write_hex(path, samples):
    with open(path, "w") as out:
        out.write("".join(f"{int(v):03x}\n" for v in np.asarray(samples).reshape(-1)))


class Job:
    """One job of a campaign: its settings, the reference image with the
    faults placed in it, the rules for the DRAM model and what the block
    must log and return."""

    def __init__(self, settings, index, seed):
        self.index = index
        self.rng = np.random.default_rng([seed, index])
        self.depth = settings["depths"][index % len(settings["depths"])]
        self.width = settings.get("width", 256)
        self.height = settings.get("height", 64)
        self.cols = self.width // codec.TILE_COLS
        self.rows = (self.height // codec.TILE_ROWS, self.height // 2 // codec.TILE_ROWS)
        sources = settings["sources"]
        self.source = sources[index % len(sources)]
        self.reference_source = sources[(index + 1) % len(sources)]
        self.frame_index = (2 * index) % 10
        self.reference_index = (2 * index + 1) % 10
        self.target_tag = (2 * index + 1) % 256
        self.reference_tag = (2 * index + 2) % 256
        self.target_set = index % TARGET_SETS
        self.reference_set = TARGET_SETS + index % REFERENCE_SETS
        self.read_timeout, self.write_timeout = settings.get("timeouts", [2000, 2000])
        top = 1 << self.depth
        self.conceal = [int(v) for v in self.rng.integers(0, top, 3)]
        self.conceal_slverr = bool(self.rng.integers(0, 2))
        self.rules = []
        self.flips = []
        self.faults = []
        self.notes = []
        self.trials = []
        self.concealed = set()
        self.failed_targets = set()
        self.stale = 0
        self.injected = 0
        self.number = 0

    def tiles(self):
        return [(p, r, c) for p in (0, 1) for r in range(self.rows[p]) for c in range(self.cols)]

    def note(self, tag, tile, text):
        self.notes.append(f"note {tag} {tile[0]} {tile[1]} {tile[2]} job {self.index} fault {self.number}: {text}")

    def expect(self, tile, tag, cause, recovered=-1, last_col=None):
        last_col = tile[2] if last_col is None else last_col
        self.faults.append(f"fault {tile[0]} {tile[1]} {tile[2]} {last_col} {tag} {cause} {recovered}")

    def rule(self, kind, address, nth, resp, latency=None):
        if latency is None:
            latency = int(self.rng.integers(100, 251))
        self.rules.append(f"rule {kind} {address:x} {nth} {resp} {latency}")

    def late(self):
        """Latency past the read timeout: before the tracker may be reused,
        or after, when only the generation tells the response apart."""
        low, high = (1.2, 1.8) if self.rng.integers(0, 2) else (2.2, 2.8)
        return int(self.rng.uniform(low, high) * self.read_timeout)

    # Reference frame

    def build_reference(self, seed):
        luma, chroma = frame(self.reference_source, self.reference_index, self.width, self.height, self.depth, seed)
        self.ref_bases = plane_bases(set_bases(self.reference_set))
        self.image = dram.DramImage()
        dram.write_frame(self.image, self.ref_bases, luma, chroma, self.depth, self.reference_tag)

    def record(self, tile):
        return dram.read_record(self.image, self.ref_bases[tile[0]], *tile[1:])

    def flip_bits(self, address, bits):
        for bit in bits:
            value = self.image.read(address + bit // 8, 1)[0] ^ (1 << (bit % 8))
            self.image.write(address + bit // 8, [value])

    def model_cause(self, tile):
        cause = dram.logged_cause(self.image, self.ref_bases, *tile, self.reference_tag, self.depth)
        return CAUSE[cause] if cause else None

    def reference_fault(self, kind, tile, row_tiles):
        """Place one fault on a reference tile. Returns False when the tile
        does not suit the kind."""
        plane, row, col = tile
        tag = self.reference_tag
        header_addr = dram.header_address(self.ref_bases[plane], row, col)
        slot = dram.slot_address(self.ref_bases[plane], row, col)
        header, words = self.record(tile)
        if kind == "record_flip":
            count = int(self.rng.integers(1, 4))
            bits = sorted(int(b) for b in self.rng.choice(len(words) * 128, count, replace=False))
            self.flip_bits(slot, bits)
            text = f"record bits {','.join(map(str, bits))} flipped"
        elif kind == "header_flip":
            count = int(self.rng.integers(1, 4))
            bits = sorted(int(b) for b in self.rng.choice(16, count, replace=False))
            self.flip_bits(header_addr, bits)
            text = f"header {header:04x} bits {','.join(map(str, bits))} flipped"
        elif kind == "header_corrupt":
            choice = int(self.rng.integers(0, 3))
            if choice == 0:
                value = codec.make_header(header & 3, (header >> 2) & 7, tag ^ 0x55)
                text = f"header {header:04x} of another frame (tag {tag ^ 0x55})"
            elif choice == 1:
                value = 0
                text = f"header {header:04x} cleared"
            else:
                value = int(self.rng.integers(0, 1 << 16))
                text = f"header {header:04x} replaced by {value:04x}"
            if value == header:
                return False
            self.image.write(header_addr, value.to_bytes(2, "little"))
        elif kind == "verify_fail":
            # Two flips in mode and sector bits that leave a valid header
            # disagreeing with the prefix, then a verify read that fails
            options = []
            for first in range(5):
                for second in range(first + 1, 5):
                    value = header ^ (1 << first) ^ (1 << second)
                    if codec.check_header(value, tag, self.depth) is None:
                        options.append((first, second, value))
            if not options:
                return False
            first, second, value = options[int(self.rng.integers(0, len(options)))]
            self.image.write(header_addr, value.to_bytes(2, "little"))
            if self.model_cause(tile) != CAUSE["CAUSE_HEADER"]:
                self.image.write(header_addr, header.to_bytes(2, "little"))
                return False
            resp = DROP if self.rng.integers(0, 2) else int(self.rng.integers(2, 4))
            self.rule("R", slot, 2, resp)
            self.expect(tile, tag, CAUSE["CAUSE_LENGTH"])
            self.concealed.add(tile)
            self.note(tag, tile, f"header {header:04x} bits {first},{second} flipped, verify read "
                      f"{'dropped' if resp == DROP else f'resp {resp}'}, cause 2 expected")
            return True
        elif kind in ("read_error", "read_drop", "read_late"):
            if kind == "read_error":
                resp = int(self.rng.integers(2, 4))
                self.rule("R", slot, 1, resp)
                cause = CAUSE["CAUSE_READ_ERROR"]
                text = f"record read resp {resp}"
            elif kind == "read_drop":
                self.rule("R", slot, 1, DROP)
                cause = CAUSE["CAUSE_READ_TIMEOUT"]
                text = "record read response dropped"
            else:
                latency = self.late()
                self.rule("R", slot, 1, 0, latency)
                self.stale += 1
                cause = CAUSE["CAUSE_READ_TIMEOUT"]
                text = f"record read answered after {latency} cycles"
            self.expect(tile, tag, cause)
            self.concealed.add(tile)
            self.note(tag, tile, f"{text}, cause {cause} expected")
            return True
        elif kind == "header_row":
            address = dram.header_address(self.ref_bases[plane], row, 0)
            choice = int(self.rng.integers(0, 3))
            if choice == 0:
                resp = int(self.rng.integers(2, 4))
                self.rule("R", address, 1, resp)
                text = f"header row read resp {resp}"
            elif choice == 1:
                self.rule("R", address, 1, DROP)
                text = "header row read response dropped"
            else:
                latency = self.late()
                self.rule("R", address, 1, 0, latency)
                self.stale += 1
                text = f"header row read answered after {latency} cycles"
            for other in row_tiles:
                self.expect(other, tag, CAUSE["CAUSE_HEADER_READ"])
                self.concealed.add(other)
                self.note(tag, other, f"{text}, cause 8 expected")
            return True
        elif kind == "ecc_double":
            bits = sorted(int(b) for b in self.rng.choice(137, 2, replace=False))
            self.flips.append(f"flip {plane} {row} {col} {slot:x} {words[0]:032x} {bits[0]} {bits[1]}")
            self.expect(tile, tag, CAUSE["CAUSE_ECC"])
            self.concealed.add(tile)
            self.note(tag, tile, f"ring bits {bits[0]},{bits[1]} of the first record word flipped, cause 5 expected")
            return True
        else:
            raise ValueError(kind)
        cause = self.model_cause(tile)
        if cause is None:
            raise RuntimeError(f"job {self.index} tile {tile}: {text} is not detected by the model")
        self.expect(tile, tag, cause)
        self.concealed.add(tile)
        self.note(tag, tile, f"{text}, cause {cause} expected")
        return True

    def detection_trial(self, tile):
        plane, row, col = tile
        header, words = self.record(tile)
        slot = dram.slot_address(self.ref_bases[plane], row, col)
        count = int(self.rng.integers(4, 17))
        bits = sorted(int(b) for b in self.rng.choice(len(words) * 128, count, replace=False))
        self.flip_bits(slot, bits)
        cause = self.model_cause(tile)
        text = f"{count} record bits {','.join(map(str, bits))} flipped"
        if cause is not None:
            self.expect(tile, self.reference_tag, cause)
            self.concealed.add(tile)
        self.trials.append(f"trial {self.reference_tag} {plane} {row} {col}")
        self.note(self.reference_tag, tile, f"{text}, model cause {cause or 'none'}")

    # Target frame

    def target_fault(self, kind, tile, split=False):
        plane, row, col = tile
        tag = self.target_tag
        bases = plane_bases(set_bases(self.target_set))
        slot = dram.slot_address(bases[plane], row, col)
        line = dram.header_address(bases[plane], row, col - col % 8)
        outcomes = {"error": CAUSE["CAUSE_WRITE_ERROR"], "drop": CAUSE["CAUSE_WRITE_TIMEOUT"]}
        if kind.startswith("header_write"):
            cause = CAUSE["CAUSE_HEADER_WRITE"]
            attempts = ["drop" if kind == "header_write_drop" else "error"]
            if kind == "header_write_fail":
                attempts = [("error", "drop")[int(self.rng.integers(0, 2))] for _ in range(2)]
            text = ""
            # A split line sits in the plane's last tile row, and the first
            # record write of one of its later tiles fails as well. Such a
            # line often goes out in parts at the end of the frame, with the
            # failed tile's header in a later write than the line's first.
            if split and self.cols - col > 1:
                other = (plane, row, col + int(self.rng.integers(1, min(8, self.cols - col))))
                attempt = ("error", "drop")[int(self.rng.integers(0, 2))]
                self.rule("W", dram.slot_address(bases[plane], row, other[2]), 1,
                          DROP if attempt == "drop" else int(self.rng.integers(2, 4)))
                self.expect(other, tag, outcomes[attempt], 1)
                self.note(tag, other,
                          f"record write {attempt} in a failing header line, cause {outcomes[attempt]} expected")
                text = f", record write of column {other[2]} {attempt}"
            # The record names the first tile that the failed write carries,
            # which the testbench takes from the write's strobes. Whether the
            # second failed write of the line is the first one's retry shows
            # there too.
            for nth, attempt in enumerate(attempts, 1):
                self.rule("W", line, nth, DROP if attempt == "drop" else 2)
                self.expect(tile, tag, cause, 1 if nth == 1 else -1, col + 7)
            self.note(tag, tile, f"header line write {'+'.join(attempts)}{text}, cause 11 expected")
            return
        if kind == "write_late":
            latency = int(self.rng.uniform(1.3, 1.7) * self.write_timeout)
            self.rule("W", slot, 1, 0, latency)
            self.expect(tile, tag, CAUSE["CAUSE_WRITE_TIMEOUT"], 1)
            self.note(tag, tile, f"record write answered after {latency} cycles, cause 10 expected")
            return
        attempts = ["error" if kind == "write_error" else "drop"]
        if kind == "write_fail":
            attempts = [("error", "drop")[int(self.rng.integers(0, 2))] for _ in range(2)]
            self.failed_targets.add(tile)
        for nth, attempt in enumerate(attempts, 1):
            self.rule("W", slot, nth, DROP if attempt == "drop" else int(self.rng.integers(2, 4)))
            self.expect(tile, tag, outcomes[attempt], 1 if nth == 1 else 0)
        self.note(tag, tile, f"record write {'+'.join(attempts)}, causes "
                  f"{','.join(str(outcomes[a]) for a in attempts)} expected")

    # Placement

    def place(self, mode, count):
        tiles = self.tiles()
        if mode == "detection":
            for self.number, index in enumerate(self.rng.permutation(len(tiles))[:count]):
                self.detection_trial(tiles[int(index)])
            self.injected = count
            return
        kinds = list(READ_KINDS) + list(WRITE_KINDS)
        weights = np.array([READ_KINDS.get(k, 0) + WRITE_KINDS.get(k, 0) for k in kinds], dtype=float)
        used_reference = set()
        used_target = set()
        header_row_done = False
        placed = 0
        attempts = 0
        while placed < count and attempts < 50 * count:
            attempts += 1
            kind = kinds[int(self.rng.choice(len(kinds), p=weights / weights.sum()))]
            tile = tiles[int(self.rng.integers(0, len(tiles)))]
            plane, row, col = tile
            if kind in READ_KINDS:
                if kind == "header_row":
                    row_tiles = [(plane, row, c) for c in range(self.cols)]
                    if header_row_done or used_reference & set(row_tiles):
                        continue
                    header_row_done = True
                else:
                    row_tiles = [tile]
                    if tile in used_reference:
                        continue
                if not self.reference_fault(kind, tile, row_tiles):
                    continue
                used_reference.update(row_tiles)
            else:
                split = False
                if kind.startswith("header_write"):
                    split = bool(self.rng.integers(0, 2))
                    if split:
                        row = self.rows[plane] - 1
                    group = {(plane, row, c) for c in range(col - col % 8, col - col % 8 + 8)}
                    if used_target & group:
                        continue
                    tile = (plane, row, col - col % 8)
                    used_target.update(group)
                    # No other fault goes into the line
                    used_target.add(("line", plane, row, col // 8))
                else:
                    if tile in used_target or ("line", plane, row, col // 8) in used_target:
                        continue
                    used_target.add(tile)
                self.target_fault(kind, tile, split)
            placed += 1
            self.number = placed
        self.injected = placed

    # Files

    def write(self, folder, seed):
        os.makedirs(folder, exist_ok=True)
        luma, chroma = frame(self.source, self.frame_index, self.width, self.height, self.depth, seed)
        write_hex(os.path.join(folder, "frame_luma.hex"), luma)
        write_hex(os.path.join(folder, "frame_chroma.hex"), chroma)

        # Target image: every tile as the model writes it, and a tile whose
        # record write failed twice with an invalid header
        bases = plane_bases(set_bases(self.target_set))
        lines = []
        for plane, samples in enumerate((luma, chroma)):
            grid = split(samples)
            for row in range(grid.shape[0]):
                for col in range(grid.shape[1]):
                    header_addr = dram.header_address(bases[plane], row, col)
                    if (plane, row, col) in self.failed_targets:
                        lines.append(f"I {header_addr:010x} 00")
                        continue
                    header, words, _, _ = codec.encode_tile(grid[row, col], plane, row, col, self.target_tag, self.depth)
                    record = b"".join(int(w).to_bytes(dram.WORD_BYTES, "little") for w in words)
                    slot = dram.slot_address(bases[plane], row, col)
                    lines += [f"A {header_addr + i:010x} {v:02x}" for i, v in enumerate(header.to_bytes(2, "little"))]
                    lines += [f"A {slot + i:010x} {v:02x}" for i, v in enumerate(record)]
        with open(os.path.join(folder, "dram_expect.txt"), "w") as out:
            out.write("\n".join(lines) + "\n")

        with open(os.path.join(folder, "dram_preload.txt"), "w") as out:
            out.write("".join(f"A {a:010x} {b:02x}\n" for a, b in self.image.written()))

        # Expected reads: concealment for every faulted tile, with SLVERR
        # when the job asks for it, and the model's decode for the rest
        with open(os.path.join(folder, "reads_expect.txt"), "w") as out:
            for tile in self.tiles():
                if tile in self.concealed:
                    samples = codec.conceal_tile(tile[0], self.conceal)
                    mark = "S" if self.conceal_slverr else "R"
                else:
                    header, words = self.record(tile)
                    samples, cause = codec.decode_tile(header, words, *tile, self.reference_tag, self.depth)
                    if cause is not None:
                        raise RuntimeError(f"job {self.index} tile {tile}: unexpected cause {cause}")
                    mark = "R"
                out.write(f"{mark} {tile[0]} {tile[1]} {tile[2]}\n")
                out.write("".join(f"{int(v):03x}\n" for v in np.asarray(samples).reshape(-1)))

        with open(os.path.join(folder, "campaign.txt"), "w") as out:
            out.write(f"preload {os.path.join(folder, 'dram_preload.txt')}\n")
            out.write(f"faults {self.injected}\n")
            out.write("".join(f"{line}\n" for line in self.rules + self.flips + self.trials + self.notes))

    def case_lines(self, folder, read_delay):
        return [
            "job",
            f"frame_parity {self.index % 2}",
            f"depth10 {int(self.depth == 10)}",
            f"width_tiles {self.cols}",
            f"height_rows {self.rows[0]}",
            f"target_tag {self.target_tag}",
            f"reference_tag {self.reference_tag}",
            f"target_set {self.target_set}",
            f"reference_set {self.reference_set}",
            f"window {self.rows[0]} 2 {self.rows[1]} 1",
            f"timeouts {self.read_timeout} {self.write_timeout}",
            "conceal {} {} {}".format(*self.conceal),
            f"conceal_slverr {int(self.conceal_slverr)}",
            f"frame_luma {os.path.join(folder, 'frame_luma.hex')}",
            f"frame_chroma {os.path.join(folder, 'frame_chroma.hex')}",
            f"expect {os.path.join(folder, 'dram_expect.txt')}",
            f"reads {os.path.join(folder, 'reads_expect.txt')}",
            "read_pattern raster",
            f"read_delay {read_delay}",
            f"campaign {os.path.join(folder, 'campaign.txt')}",
        ] + self.faults + ["end"]


    def tiering_entry(self, folder):
        faulted = {tuple(int(v) for v in line.split()[1:4]) for line in self.faults} | self.concealed
        return {
            "index": self.index,
            "depth": self.depth,
            "width_tiles": self.cols,
            "height_rows": self.rows[0],
            "window": [self.rows[0], 2, self.rows[1], 1],
            "luma_sectors": 5456,
            "reference_tag": self.reference_tag,
            "reference_bases": set_bases(self.reference_set),
            "target_bases": set_bases(self.target_set),
            "reference_image": os.path.join(folder, "dram_preload.txt"),
            "target_image": os.path.join(folder, "dram_expect.txt"),
            "exact_writes": not any(rule.split()[1] == "W" for rule in self.rules),
            "faulted": sorted(faulted),
            "hit_latency": None,
        }


def make_job(arguments):
    settings, index, count, seed, out = arguments
    job = Job(settings, index, seed)
    job.build_reference(seed)
    job.place(settings.get("mode", "faults"), count)
    folder = os.path.join(out, f"job{index}")
    job.write(folder, seed)
    return (job.case_lines(folder, settings.get("read_delay", 7000)), job.stale, job.injected, len(job.trials),
            job.tiering_entry(folder))


def build(case, out, seed, header_lines):
    """Write case.txt and the job folders of a campaign case. header_lines
    are the traffic and set lines that make_case.py writes for every case."""
    settings = case["campaign"]
    total = settings.get("trials" if settings.get("mode") == "detection" else "faults")
    per_job = settings["per_job"]
    counts = [per_job] * (total // per_job) + ([total % per_job] if total % per_job else [])
    work = [(settings, index, count, seed, out) for index, count in enumerate(counts)]
    with multiprocessing.Pool(2) as pool:
        results = pool.map(make_job, work)
    lines = list(header_lines) + ["campaign 1"]
    stale = 0
    injected = 0
    trials = 0
    tiering_jobs = []
    for job_lines, job_stale, job_injected, job_trials, tiering in results:
        lines += job_lines
        tiering_jobs.append(tiering)
        stale += job_stale
        injected += job_injected
        trials += job_trials
    lines.append(f"expect_stale {stale}")
    with open(os.path.join(out, "case.txt"), "w") as target:
        target.write("\n".join(lines) + "\n")
    traffic = case.get("traffic", {})
    with open(os.path.join(out, "tiering.json"), "w") as target:
        json.dump({"counters": bool(case.get("counters", True)),
                   "read_latency": int(traffic.get("dram_latency", [100, 250])[1]), "jobs": tiering_jobs},
                  target, indent=1)
    print(f"{out}: {len(counts)} jobs, {injected} faults placed, {trials} detection trials, {stale} late responses")
    if injected != total:
        print(f"only {injected} of {total} faults could be placed", file=sys.stderr)
        return 1
    return 0
