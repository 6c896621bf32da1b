#!/usr/bin/env python3
"""Self-checks of the reference model."""

import os
import sys
import tempfile
import unittest
from unittest import mock

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import job  # noqa: E402
from bdn_model import codec, dram, frames, stimulus, tiles, vectorfile  # noqa: E402


def record_of(words):
    return codec.words_to_int(words)


def bit_string(record, start, count):
    return "".join(str((record >> (start + i)) & 1) for i in range(count))


def round_trip(test, case):
    header, words, mode, sectors = codec.encode_tile(case.samples, case.plane, case.row, case.col, case.tag, case.depth)
    samples, cause = codec.decode_tile(header, words, case.plane, case.row, case.col, case.tag, case.depth)
    test.assertIsNone(cause, case.name)
    test.assertTrue(np.array_equal(samples, case.samples), case.name)
    test.assertEqual(len(words), 2 * sectors)
    return header, words, mode, sectors


class CrcTest(unittest.TestCase):
    def test_known_value(self):
        message = b"123456789"
        bits = [(byte >> (7 - i)) & 1 for byte in message for i in range(8)]
        self.assertEqual(codec.crc_bits(bits, 0xFFFF), 0x29B1)
        self.assertEqual(codec.crc_bytes_msb_first(message, 0xFFFF), 0x29B1)

    def test_record_engine_matches_bit_engine(self):
        rng = np.random.default_rng(5)
        for _ in range(40):
            sectors = int(rng.integers(1, 7))
            record = int.from_bytes(rng.bytes(sectors * 32), "little")
            seed = int(rng.integers(0, 1 << 16))
            bits = [(record >> i) & 1 for i in range(sectors * codec.SECTOR_BITS)]
            for i in range(codec.CRC_LSB, codec.CRC_LSB + 16):
                bits[i] = 0
            self.assertEqual(codec.crc_record(record, sectors, seed), codec.crc_bits(bits, seed))

    def test_seed(self):
        self.assertEqual(codec.crc_seed(0, 0, 0, 0), 0xFFFF)
        self.assertEqual(codec.crc_seed(1, 0x1FF, 0x3F, 0xFF), 0xFF00)
        self.assertEqual(codec.crc_seed(0, 1, 2, 0x01), 0xFFFF ^ 0x0042 ^ 0x0100)


class HeaderTest(unittest.TestCase):
    def test_parity_and_fields(self):
        for mode in range(4):
            for sectors in range(8):
                for tag in (0, 1, 0x80, 0xFF):
                    h = codec.make_header(mode, sectors, tag)
                    self.assertEqual(bin(h).count("1") % 2, 0)
                    fields = codec.parse_header(h)
                    self.assertEqual((fields["mode"], fields["sectors"], fields["tag"], fields["reserved"]), (mode, sectors, tag, 0))

    def test_checks(self):
        for depth in (8, 10):
            raw = codec.raw_sectors(depth)
            self.assertEqual(codec.check_header(0, 0, depth), "CAUSE_HEADER")
            self.assertEqual(codec.check_header(codec.make_header(1, 2, 7), 8, depth), "CAUSE_HEADER_TAG")
            self.assertEqual(codec.check_header(codec.make_header(1, 2, 7) ^ 0x8000, 7, depth), "CAUSE_HEADER")
            reserved = codec.make_header(1, 2, 7) ^ 0x2000 ^ 0x8000
            self.assertEqual(codec.check_header(reserved, 7, depth), "CAUSE_HEADER")
            for sectors in range(8):
                self.assertEqual(codec.check_header(codec.make_header(3, sectors, 9), 9, depth), None if sectors == 1 else "CAUSE_HEADER")
                self.assertEqual(codec.check_header(codec.make_header(2, sectors, 9), 9, depth), None if sectors == raw else "CAUSE_HEADER")
                ok = 1 <= sectors <= (5 if depth == 8 else 6)
                self.assertEqual(codec.check_header(codec.make_header(1, sectors, 9), 9, depth), None if ok else "CAUSE_HEADER")


class ExampleTest(unittest.TestCase):
    """The worked example at the end of the tile format."""

    def test_example(self):
        s = np.full((4, 32), 129, dtype=np.int64)
        s[0, :4] = [130, 131, 131, 129]
        s[1:, :] = s[0, :]
        self.assertEqual(list(codec.predict(s, 0, 8)[0, :4]), [128, 130, 131, 131])
        self.assertEqual(list(codec.wrap_residual(s - codec.predict(s, 0, 8), 8)[0, :4]), [2, 1, 0, -2])
        self.assertEqual(list(codec.mapped_residuals(s, 0, 8)[0, :4]), [4, 2, 0, 3])
        _, ks = codec.rice_schedule(codec.mapped_residuals(s, 0, 8), 8)
        self.assertEqual(list(ks[0, :2]), [2, 2])
        header, words, mode, _ = codec.encode_tile(s, 0, 3, 4, 0x11, 8)
        self.assertEqual(mode, codec.MODE_COMPRESSED)
        self.assertEqual(bit_string(record_of(words), 64, 13), "1000001" + "000011")


class HandWorkedTest(unittest.TestCase):
    """Small cases worked out by hand from the tile format."""

    def test_chroma_prediction(self):
        s = np.full((4, 32), 50, dtype=np.int64)
        s[0, :4] = [10, 200, 12, 190]
        s[1, :4] = [11, 205, 13, 180]
        p = codec.predict(s, 1, 8)
        self.assertEqual(list(p[0, :4]), [128, 128, 10, 200])
        self.assertEqual(list(p[1, :4]), [10, 200, 12, 195])
        self.assertEqual(list(codec.mapped_residuals(s, 1, 8)[0, :4]), [235, 144, 4, 19])

    def test_escape_bits(self):
        s = np.zeros((4, 32), dtype=np.int64)
        s[3, 31] = 5
        _, words, mode, _ = codec.encode_tile(s, 0, 0, 0, 0, 8)
        self.assertEqual(mode, codec.MODE_COMPRESSED)
        # m = 255 escapes at k = 2, the sum of 16 raises k to 3, then zeros lower it
        want = "1" * 16 + "0" + "11111111" + "00" + "0" + "0" + "000" + "000" + "0" + "0" + "00" + "00"
        self.assertEqual(bit_string(record_of(words), 64, len(want)), want)

    def test_quotient_fifteen(self):
        s = np.zeros((4, 32), dtype=np.int64)
        s[3, 31] = 5
        s[0, 0] = 128 + 30
        _, words, _, _ = codec.encode_tile(s, 0, 0, 0, 0, 8)
        # m = 60 at k = 2 is q = 15, still a unary code with its zero, and the
        # second sample wraps to r = 98, m = 196, an escape
        want = "1" * 15 + "0" + "1" * 16 + "00" + "00100011"
        self.assertEqual(bit_string(record_of(words), 64, len(want)), want)


class RecordLayoutTest(unittest.TestCase):
    def test_constant(self):
        for depth in (8, 10):
            s = np.empty((4, 32), dtype=np.int64)
            s[:, 0::2] = 3
            s[:, 1::2] = (1 << depth) - 2
            header, words, mode, sectors = codec.encode_tile(s, 1, 7, 9, 0x42, depth)
            record = record_of(words)
            self.assertEqual((mode, sectors, len(words)), (codec.MODE_CONSTANT, 1, 2))
            self.assertEqual(codec.prefix_lengths(record), [0, 0, 0, 0])
            self.assertEqual((record >> 64) & ((1 << depth) - 1), 3)
            self.assertEqual((record >> (64 + depth)) & ((1 << depth) - 1), (1 << depth) - 2)
            self.assertEqual(record >> (64 + 2 * depth), 0)
            self.assertEqual(header, codec.make_header(3, 1, 0x42))

    def test_raw(self):
        rng = np.random.default_rng(9)
        for depth in (8, 10):
            s = rng.integers(0, 1 << depth, (4, 32))
            header, words, mode, sectors = codec.encode_tile(s, 0, 1, 1, 0, depth)
            record = record_of(words)
            self.assertEqual((mode, sectors), (codec.MODE_RAW, codec.raw_sectors(depth)))
            self.assertEqual(codec.prefix_lengths(record), [32 * depth] * 4)
            for i, value in enumerate(s.reshape(-1)):
                self.assertEqual((record >> (64 + i * depth)) & ((1 << depth) - 1), value)
            self.assertEqual(record >> (64 + 128 * depth), 0)

    def test_raw_under_compressed_header(self):
        # A raw prefix disagrees with a compressed header, and the verify
        # read's CRC passes, so the header is blamed
        bases = (dram.PlaneBases(0x1000, 0x10000), dram.PlaneBases(0x2000, 0x20000))
        rng = np.random.default_rng(11)
        for depth in (8, 10):
            image = dram.DramImage()
            s = rng.integers(0, 1 << depth, (4, 32))
            header, words, mode, sectors = codec.encode_tile(s, 0, 2, 3, 0x45, depth)
            self.assertEqual(mode, codec.MODE_RAW)
            flipped = header ^ 3
            self.assertEqual(codec.parse_header(flipped)["mode"], codec.MODE_COMPRESSED)
            self.assertIsNone(codec.check_header(flipped, 0x45, depth))
            samples, cause = codec.decode_tile(flipped, words, 0, 2, 3, 0x45, depth)
            self.assertEqual((samples, cause), (None, "CAUSE_LENGTH"))
            dram.write_record(image, bases[0], 2, 3, flipped, words)
            self.assertEqual(dram.logged_cause(image, bases, 0, 2, 3, 0x45, depth), "CAUSE_HEADER")

    def test_compressed_padding_and_lengths(self):
        for case in stimulus.random_cases(200, 21):
            header, words, mode, sectors = round_trip(self, case)
            record = record_of(words)
            if mode != codec.MODE_COMPRESSED:
                continue
            lengths = codec.prefix_lengths(record)
            size = 64 + sum(lengths)
            self.assertLess(size, codec.RAW_BITS[case.depth])
            self.assertEqual(sectors, codec.record_sectors(size))
            self.assertEqual(record >> size, 0)
            for length in lengths:
                self.assertTrue(32 <= length <= 32 * (16 + case.depth))


class RoundTripTest(unittest.TestCase):
    def test_random(self):
        for case in stimulus.random_cases(400, 3):
            round_trip(self, case)

    def test_directed(self):
        for case in stimulus.directed_cases(1):
            round_trip(self, case)

    def test_lavfi(self):
        for case in stimulus.lavfi_cases(150, 4):
            round_trip(self, case)

    def test_vectorized_summary(self):
        cases = stimulus.random_cases(200, 8) + stimulus.directed_cases(2)
        for case in cases:
            header, _, mode, sectors = codec.encode_tile(case.samples, case.plane, case.row, case.col, case.tag, case.depth)
            modes, _, counts = codec.record_summary(case.samples, case.plane, case.depth)
            self.assertEqual((int(modes), int(counts)), (mode, sectors), case.name)


class DirectedSetTest(unittest.TestCase):
    def test_size_edges(self):
        cases = {(c.name, c.depth): c for c in stimulus.directed_cases(1)}
        for depth in (8, 10):
            raw = codec.RAW_BITS[depth]
            for plane in (0, 1):
                at = cases[(f"size_at_raw_p{plane}", depth)]
                under = cases[(f"size_raw_minus_1_p{plane}", depth)]
                self.assertEqual(int(codec.compressed_size(at.samples, plane, depth)), raw)
                self.assertEqual(int(codec.compressed_size(under.samples, plane, depth)), raw - 1)
                _, _, mode, sectors = round_trip(self, at)
                self.assertEqual((mode, sectors), (codec.MODE_RAW, codec.raw_sectors(depth)))
                _, words, mode, sectors = round_trip(self, under)
                self.assertEqual((mode, sectors), (codec.MODE_COMPRESSED, codec.raw_sectors(depth)))
                self.assertEqual(64 + sum(codec.prefix_lengths(record_of(words))), raw - 1)

    def test_k_transitions(self):
        for depth in (8, 10):
            seen = set()
            for case in stimulus.directed_cases(1, (depth,)):
                _, ks = codec.rice_schedule(codec.mapped_residuals(case.samples, case.plane, depth), depth)
                for row in ks.reshape(-1, 16):
                    seen.update(zip(row[:-1].tolist(), row[1:].tolist()))
            for k in range(depth):
                self.assertIn((k, k), seen)
                if k > 0:
                    self.assertIn((k, k - 1), seen)
                if k < depth - 1:
                    self.assertIn((k, k + 1), seen)

    def test_escapes_in_chroma(self):
        for depth in (8, 10):
            count = sum(
                stimulus.escape_count(c.samples, 1, depth)
                for c in stimulus.directed_cases(1, (depth,))
                if c.plane == 1 and c.name.startswith("escape")
            )
            self.assertGreater(count, 20)


class FaultTest(unittest.TestCase):
    def setUp(self):
        self.cases = [c for c in stimulus.directed_cases(1) if not c.name.startswith("k_walk")][::3]

    def test_header_faults(self):
        for case in self.cases:
            header, words, _, _ = codec.encode_tile(case.samples, case.plane, case.row, case.col, case.tag, case.depth)
            decode = lambda h, tag=case.tag: codec.decode_tile(h, words, case.plane, case.row, case.col, tag, case.depth)[1]
            self.assertEqual(decode(header, case.tag ^ 0x10), "CAUSE_HEADER_TAG")
            for bit in range(16):
                self.assertEqual(decode(header ^ (1 << bit)), "CAUSE_HEADER")
            self.assertEqual(decode(0), "CAUSE_HEADER")

    def test_record_flips(self):
        rng = np.random.default_rng(11)
        for case in self.cases:
            header, words, _, sectors = codec.encode_tile(case.samples, case.plane, case.row, case.col, case.tag, case.depth)
            record = record_of(words)
            for _ in range(30):
                flips = rng.choice(sectors * codec.SECTOR_BITS, size=int(rng.integers(1, 4)), replace=False)
                bad = record
                for bit in flips:
                    bad ^= 1 << int(bit)
                _, cause = codec.decode_tile(header, codec.int_to_words(bad, 2 * sectors), case.plane, case.row, case.col, case.tag, case.depth)
                if min(flips) >= codec.CRC_LSB:
                    self.assertEqual(cause, "CAUSE_CRC")
                else:
                    self.assertIn(cause, ("CAUSE_CRC", "CAUSE_LENGTH"))

    def test_wrong_slot(self):
        for case in self.cases:
            header, words, _, _ = codec.encode_tile(case.samples, case.plane, case.row, case.col, case.tag, case.depth)
            for plane, row, col in ((case.plane ^ 1, case.row, case.col), (case.plane, case.row ^ 1, case.col), (case.plane, case.row, case.col ^ 32)):
                self.assertEqual(codec.decode_tile(header, words, plane, row, col, case.tag, case.depth)[1], "CAUSE_CRC")

    def test_consumed_length(self):
        case = stimulus.TileCase("smooth", 0, 5, 6, 8, 0x33, stimulus.random_tile(np.random.default_rng(2), 8, "smooth"))
        header, words, mode, sectors = codec.encode_tile(case.samples, 0, 5, 6, 0x33, 8)
        self.assertEqual(mode, codec.MODE_COMPRESSED)
        record = record_of(words) & ~((1 << 64) - 1)
        lengths = codec.prefix_lengths(record_of(words))
        lengths[0] += 1
        lengths[1] -= 1
        for row, length in enumerate(lengths):
            record |= length << (12 * row)
        record |= codec.crc_record(record, sectors, codec.crc_seed(0, 5, 6, 0x33)) << 48
        samples, cause = codec.decode_tile(header, codec.int_to_words(record, 2 * sectors), 0, 5, 6, 0x33, 8)
        self.assertEqual(cause, "CAUSE_LENGTH")
        self.assertIsNotNone(samples)

    def test_prefix_against_header(self):
        case = stimulus.TileCase("smooth", 1, 5, 6, 10, 0x33, stimulus.random_tile(np.random.default_rng(3), 10, "smooth"))
        header, words, mode, sectors = codec.encode_tile(case.samples, 1, 5, 6, 0x33, 10)
        self.assertEqual(mode, codec.MODE_COMPRESSED)
        other = codec.make_header(mode, sectors + 1, 0x33)
        padded = words + [0, 0]
        self.assertEqual(codec.decode_tile(other, padded, 1, 5, 6, 0x33, 10)[1], "CAUSE_LENGTH")
        as_raw = codec.make_header(codec.MODE_RAW, 6, 0x33)
        self.assertEqual(codec.decode_tile(as_raw, padded + [0] * 8, 1, 5, 6, 0x33, 10)[1], "CAUSE_LENGTH")


class FrameTest(unittest.TestCase):
    def test_split_join(self):
        rng = np.random.default_rng(0)
        plane = rng.integers(0, 1024, (16, 96))
        grid = tiles.split(plane)
        self.assertEqual(grid.shape, (4, 3, 4, 32))
        self.assertTrue(np.array_equal(grid[1, 2], plane[4:8, 64:96]))
        self.assertTrue(np.array_equal(tiles.join(grid), plane))

    def test_p010_parse(self):
        values = np.arange(64 * 8 * 3 // 2) % 1024
        data = (values.astype("<u2") << 6 | 0x15).tobytes()
        y, uv = frames.parse_p010(data, 64, 8)
        self.assertTrue(np.array_equal(y.reshape(-1), values[: 64 * 8]))
        self.assertTrue(np.array_equal(uv.reshape(-1), values[64 * 8 :]))

    def test_lavfi(self):
        for depth in (8, 10):
            for source in frames.LAVFI_SOURCES:
                y, uv = frames.lavfi_frames(source, 128, 32, depth)[0]
                self.assertEqual((y.shape, uv.shape), ((32, 128), (16, 128)))
                self.assertLess(int(max(y.max(), uv.max())), 1 << depth)

    def test_missing_ffmpeg_raises(self):
        with mock.patch("shutil.which", return_value=None):
            with self.assertRaises(RuntimeError):
                frames.lavfi_frames("testsrc2", 64, 8, 8)
            with self.assertRaises(RuntimeError):
                frames.make_frames("testsrc2", 64, 8, 8)
        self.assertEqual(frames.make_frames("synthetic", 64, 8, 10)[0][0].shape, (8, 64))

    def test_size_rules(self):
        for width, height in ((100, 8), (64, 12), (4096, 8)):
            with self.assertRaises(ValueError):
                frames.check_size(width, height)


class DramTest(unittest.TestCase):
    def test_frame_image(self):
        luma, chroma = frames.lavfi_frames("smptebars", 128, 16, 10)[0]
        bases = (dram.PlaneBases(0x10000, 0x100000), dram.PlaneBases(0x20000, 0x200000))
        image = dram.DramImage()
        written = dram.write_frame(image, bases, luma, chroma, 10, 0x5A)
        addresses = {a for a, _ in image.written()}
        for plane, plane_written in enumerate(written):
            for row, col, header, mode, sectors in plane_written:
                h = bases[plane].header + (row * 64 + col) * 2
                self.assertEqual(image.read(h, 2), header.to_bytes(2, "little"))
                slot = bases[plane].data + (row * 64 + col) * 256
                self.assertIn(slot + 32 * sectors - 1, addresses)
                self.assertNotIn(slot + 32 * sectors, addresses)
        reads = [(0, r, c) for r in range(4) for c in range(4)] + [(1, r, c) for r in range(2) for c in range(4)]
        results = dram.expected_reads(image, bases, reads, 0x5A, 10, (1, 2, 3))
        grids = (tiles.split(luma), tiles.split(chroma))
        for (plane, row, col), (samples, cause) in zip(reads, results):
            self.assertIsNone(cause)
            self.assertTrue(np.array_equal(samples, grids[plane][row, col]))
        results = dram.expected_reads(image, bases, [(1, 0, 0), (0, 0, 0)], 0x5B, 10, (1, 2, 3))
        self.assertEqual(results[0][1], "CAUSE_HEADER_TAG")
        self.assertEqual(list(results[0][0][0, :4]), [2, 3, 2, 3])
        self.assertTrue(np.all(results[1][0] == 1))


    def test_logged_cause(self):
        bases = (dram.PlaneBases(0x1000, 0x10000), dram.PlaneBases(0x2000, 0x20000))
        image = dram.DramImage()
        flat = np.full((4, 32), 128, dtype=np.int64)
        flat[2, 9] = 131
        header, words, mode, sectors = codec.encode_tile(flat, 0, 0, 1, 0x21, 8)
        self.assertEqual((mode, sectors), (codec.MODE_COMPRESSED, 1))
        dram.write_record(image, bases[0], 0, 1, header, words)
        self.assertIsNone(dram.logged_cause(image, bases, 0, 0, 1, 0x21, 8))

        # Two flipped sector bits keep the parity: the header is wrong
        image.write(dram.header_address(bases[0], 0, 1), (header ^ 0b1100).to_bytes(2, "little"))
        self.assertEqual(dram.logged_cause(image, bases, 0, 0, 1, 0x21, 8), "CAUSE_HEADER")

        # A length field raised by 256 bits: the record is wrong
        dram.write_record(image, bases[0], 0, 1, header, [words[0] + (256 << 12)] + words[1:])
        self.assertEqual(dram.logged_cause(image, bases, 0, 0, 1, 0x21, 8), "CAUSE_LENGTH")


class FileTest(unittest.TestCase):
    def test_vector_file(self):
        cases = stimulus.directed_cases(1)[:30] + stimulus.random_cases(30, 6)
        vectors = [vectorfile.encode_case(c) for c in cases]
        with tempfile.TemporaryDirectory(dir="/tmp") as folder:
            path = os.path.join(folder, "v.txt")
            vectorfile.write_vectors(path, vectors)
            back = vectorfile.read_vectors(path)
        self.assertEqual(len(back), len(cases))
        for v, case in zip(back, cases):
            self.assertTrue(np.array_equal(v.samples, case.samples))
            samples, cause = codec.decode_tile(v.header, v.words, v.plane, v.row, v.col, v.tag, v.depth)
            self.assertIsNone(cause)
            self.assertTrue(np.array_equal(samples, case.samples))

    def test_job_files(self):
        with tempfile.TemporaryDirectory(dir="/tmp") as folder:
            status = job.main(["--out", folder, "--width", "64", "--height", "16", "--depth", "10", "--corrupt", "3", "--seed", "4"])
            self.assertEqual(status, 0)
            with open(os.path.join(folder, "frame_luma.hex")) as f:
                self.assertEqual(len(f.read().split()), 64 * 16)
            with open(os.path.join(folder, "frame_chroma.hex")) as f:
                self.assertEqual(len(f.read().split()), 64 * 8)
            with open(os.path.join(folder, "reads_expect.txt")) as f:
                lines = f.read().splitlines()
            self.assertEqual(len(lines), (8 + 4) * 129)
            reference = frames.lavfi_frames("testsrc2", 64, 16, 10, 1, 1)[0]
            mismatched = 0
            for i in range(0, len(lines), 129):
                _, plane, row, col = lines[i].split()
                got = np.array([int(x, 16) for x in lines[i + 1 : i + 129]]).reshape(4, 32)
                want = tiles.split(reference[int(plane)])[int(row), int(col)]
                mismatched += not np.array_equal(got, want)
            self.assertEqual(mismatched, 3)
            for name in ("dram_expect.txt", "dram_preload.txt"):
                with open(os.path.join(folder, name)) as f:
                    for line in f:
                        tag, addr, byte = line.split()
                        self.assertEqual((tag, len(addr), len(byte)), ("A", 10, 2))


if __name__ == "__main__":
    result = unittest.main(exit=False, verbosity=2).result
    sys.exit(0 if result.wasSuccessful() and result.testsRun > 0 else 1)
