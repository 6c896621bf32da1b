#!/usr/bin/env python3
"""Self-checks of the tiering model and the read trace checker."""

import os
import sys
import unittest

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bdn_model import readtrace, tiering  # noqa: E402

WIDTH = 4
HEIGHT = 16


def uniform_sectors(count=2, width=WIDTH, height=HEIGHT):
    return {(plane, row, col): count for plane, rows in ((0, height), (1, height // 2))
            for row in range(rows) for col in range(width)}


def job(window=(4, 1, 2, 0), sectors=None, luma_sectors=4096):
    return tiering.JobTiering(WIDTH, HEIGHT, window, luma_sectors, sectors or uniform_sectors())


class WindowTest(unittest.TestCase):
    def test_advance_keeps_trailing_rows(self):
        window = tiering.Window(4, 1, HEIGHT)
        self.assertEqual(list(window.request(0)), [])
        self.assertEqual(list(window.request(1)), [])
        self.assertEqual(window.first, 0)
        self.assertEqual(list(window.request(3)), [0, 1])
        self.assertEqual(window.first, 2)
        self.assertEqual(list(window.span()), [2, 3, 4, 5])

    def test_reads_above_and_inside(self):
        window = tiering.Window(4, 2, HEIGHT)
        window.request(5)
        self.assertEqual(window.first, 0)
        window.request(3)
        self.assertEqual((window.first, window.below), (1, 0))
        window.request(0)
        self.assertEqual(window.first, 1)

    def test_skip_on_fourth_read_below(self):
        window = tiering.Window(4, 1, HEIGHT)
        for row in (10, 11, 12):
            self.assertEqual(list(window.request(row)), [])
        self.assertEqual(window.below, 3)
        retired = window.request(13)
        self.assertEqual(list(retired), [0, 1, 2, 3])
        self.assertEqual((window.first, window.below), (12, 0))

    def test_read_inside_clears_count_and_above_keeps_it(self):
        window = tiering.Window(4, 1, HEIGHT)
        window.request(9)
        window.request(9)
        window.request(2)
        self.assertEqual(window.first, 1)
        self.assertEqual(window.below, 0)
        for row in (9, 9, 9):
            window.request(row)
        window.first = 2
        window.request(0)
        self.assertEqual(window.below, 3)
        window.request(9)
        self.assertEqual(window.first, 8)

    def test_window_clipped_at_frame_bottom(self):
        window = tiering.Window(4, 1, HEIGHT)
        for row in range(HEIGHT):
            window.request(row)
        self.assertEqual(window.first, HEIGHT - 2)
        self.assertEqual(list(window.span()), [HEIGHT - 2, HEIGHT - 1])

    def test_zero_trailing_rows(self):
        window = tiering.Window(2, 0, 8)
        self.assertEqual(list(window.request(1)), [0])
        self.assertEqual(window.first, 1)

    def test_bad_settings(self):
        with self.assertRaises(ValueError):
            tiering.Window(4, 4, HEIGHT)
        with self.assertRaises(ValueError):
            tiering.Window(4, 1, HEIGHT).request(HEIGHT)


class JobTest(unittest.TestCase):
    def test_skipped_rows_never_enter(self):
        model = job().run([(0, 14, 0)] * 4)
        self.assertEqual(model.windows[0].first, 13)
        self.assertEqual(model.entered_rows(0), [0, 1, 2, 3, 13, 14, 15])
        self.assertEqual(model.residency[(0, 0)].leave, 3)
        self.assertEqual(model.residency[(0, 13)].enter, 3)

    def test_planes_are_independent(self):
        model = job().run([(1, 7, 0)] * 4 + [(0, 1, 0)])
        self.assertEqual(model.windows[1].first, 7)
        self.assertEqual(model.windows[0].first, 0)
        self.assertEqual(model.outside_requests(), 3)

    def test_sectors_freed_as_rows_retire(self):
        model = job()
        requests = [(0, row, col) for row in range(HEIGHT) for col in range(WIDTH)]
        model.run(requests)
        freed = sum(model.freed(0))
        entered = sum(model.row_sectors(0, row) for row in model.entered_rows(0))
        self.assertEqual(freed + model.leaked()[0], entered)
        self.assertEqual(model.occupancy(0), 2 * WIDTH * 2)
        self.assertEqual(model.occupancy(1), 2 * WIDTH * 2)

    def test_invalid_tiles_hold_nothing(self):
        sectors = uniform_sectors(3)
        sectors[(0, 0, 1)] = None
        model = job(sectors=sectors)
        self.assertEqual(model.row_sectors(0, 0), 9)
        self.assertNotIn((0, 0, 1), model.fill_prefix(0))

    def test_fill_prefix_stops_at_region(self):
        model = job(window=(4, 1, 2, 0), sectors=uniform_sectors(5), luma_sectors=64)
        tiles = model.fill_prefix(0)
        self.assertEqual(len(tiles), 12)
        self.assertEqual(tiles[-1], (0, 2, 3))
        self.assertEqual(len(model.fill_prefix(1)), 8)

    def test_counter_bounds(self):
        model = job().run([(0, 0, 0), (0, 0, 0), (0, 12, 1)])
        bounds = model.counter_bounds()
        self.assertEqual(bounds["TILES"], (3, 3))
        self.assertEqual(bounds["TILES_MISSED+TILES_FAULTED"][0], 1)
        self.assertEqual(bounds["TILES_HIT+TILES_MERGED"][1], 2)

    def test_sectors_from_headers(self):
        from bdn_model import codec
        headers = {(0, 0, 0): codec.make_header(codec.MODE_COMPRESSED, 3, 7), (0, 0, 1): 0,
                   (0, 0, 2): codec.make_header(codec.MODE_RAW, 5, 8)}
        sectors = tiering.sectors_from_headers(headers, 7, 8)
        self.assertEqual(sectors, {(0, 0, 0): 3, (0, 0, 1): None, (0, 0, 2): None})


# Synthetic traces for the checker

LUMA_HEADER = 0x1000_0000
CHROMA_HEADER = 0x1010_0000
LUMA_DATA = 0x2000_0000
CHROMA_DATA = 0x3000_0000
TARGET = (0x4000_0000, 0x4010_0000, 0x5000_0000, 0x6000_0000)


def spec(window=(4, 1, 2, 0), luma_sectors=4096, sectors=None):
    return readtrace.JobSpec(0, 8, WIDTH, HEIGHT, window, luma_sectors,
                             (LUMA_HEADER, CHROMA_HEADER, LUMA_DATA, CHROMA_DATA), TARGET,
                             sectors or uniform_sectors(), 0, False, set())


class TraceBuilder:
    def __init__(self):
        self.lines = ["arm 0 10"]
        self.cycle = 100

    def header_row(self, plane, row):
        base = (LUMA_HEADER, CHROMA_HEADER)[plane]
        self.lines.append(f"R {self.cycle} {base + 128 * row:010x} 7 1")
        self.cycle += 10

    def record(self, plane, row, col, beats=4):
        base = (LUMA_DATA, CHROMA_DATA)[plane]
        self.lines.append(f"R {self.cycle} {base + 16384 * row + 256 * col:010x} {beats - 1} 2")
        self.cycle += 10

    def fill_window(self, plane, rows):
        for row in rows:
            self.header_row(plane, row)
            for col in range(WIDTH):
                self.record(plane, row, col)

    def request(self, plane, row, col, tiles=1, gap=10):
        self.cycle += gap
        self.lines.append(f"C 0 {self.cycle} {plane} {row} {col} {tiles}")
        self.cycle += 10

    def done(self, counters=None):
        self.cycle += 100
        self.lines.append(f"done 0 {self.cycle}")
        for offset, name in readtrace.COUNTERS.items():
            if counters is not None:
                self.lines.append(f"K 0 {self.cycle + 2} {offset:03x} {counters.get(name, 0):08x}")

    def check(self, job_spec=None, counters=False):
        checker = readtrace.Checker([job_spec or spec()], readtrace.parse_trace(self.lines), counters=counters)
        checker.run()
        return checker.errors


def clean_trace():
    trace = TraceBuilder()
    trace.fill_window(0, range(4))
    trace.fill_window(1, range(2))
    for col in range(WIDTH):
        trace.request(0, 1, col)
    trace.request(0, 2, 0, WIDTH)
    trace.fill_window(0, [4])
    return trace


class CheckerTest(unittest.TestCase):
    def test_clean_trace(self):
        trace = clean_trace()
        trace.done()
        self.assertEqual(trace.check(), [])

    def test_second_fill_while_resident(self):
        trace = clean_trace()
        trace.record(0, 3, 3)
        trace.done()
        errors = trace.check()
        self.assertEqual(len(errors), 1)
        self.assertIn("tile (0, 3, 3) record read 2 times", errors[0])

    def test_second_read_after_a_request_is_a_miss(self):
        trace = clean_trace()
        trace.request(0, 3, 1)
        trace.record(0, 3, 1)
        trace.done()
        self.assertEqual(trace.check(), [])

    def test_record_before_header(self):
        trace = TraceBuilder()
        trace.record(0, 0, 0)
        trace.fill_window(0, range(4))
        trace.done()
        self.assertIn("before any read of its header", " ".join(trace.check()))

    def test_header_row_never_in_window(self):
        trace = clean_trace()
        trace.header_row(0, 9)
        trace.done()
        self.assertIn("header row (0, 9)", " ".join(trace.check()))

    def test_header_row_twice(self):
        trace = clean_trace()
        trace.header_row(0, 3)
        trace.done()
        self.assertIn("read 2 times", " ".join(trace.check()))

    def test_record_of_retired_row(self):
        trace = clean_trace()
        trace.cycle += 200
        trace.record(0, 0, 2)
        trace.done()
        self.assertIn("tile (0, 0, 2)", " ".join(trace.check()))

    def test_record_length_from_header(self):
        trace = clean_trace()
        trace.request(0, 4, 2)
        trace.record(0, 4, 2, beats=6)
        trace.done()
        self.assertIn("6 beats", " ".join(trace.check()))

    def test_miss_header_needs_request(self):
        trace = clean_trace()
        trace.lines.append(f"R {trace.cycle} {LUMA_HEADER + 128 * 12:010x} 0 3")
        trace.done()
        self.assertIn("miss header read", " ".join(trace.check()))

    def test_miss_header_line_once(self):
        def missed(line_reads, gap=10, read_timeout=None):
            trace = clean_trace()
            trace.request(0, 12, 3)
            for _ in range(line_reads):
                trace.lines.append(f"R {trace.cycle} {LUMA_HEADER + 128 * 12:010x} 0 3")
                trace.cycle += gap
            trace.record(0, 12, 3)
            trace.done()
            job_spec = spec()
            job_spec.read_timeout = read_timeout
            return " ".join(trace.check(job_spec))

        self.assertEqual(missed(1), "")
        self.assertIn("header line (plane 0 row 12 cols 0 to 7) was read 2 times", missed(2))
        self.assertIn("3 times", missed(3, gap=300, read_timeout=1000))
        self.assertEqual(missed(2, gap=1000, read_timeout=1000), "")

    def test_miss_header_line_per_request(self):
        # Two misses of one line may each read it, a third read is one too many
        def missed(line_reads):
            trace = clean_trace()
            trace.request(0, 12, 1)
            trace.request(0, 12, 2)
            for _ in range(line_reads):
                trace.lines.append(f"R {trace.cycle} {LUMA_HEADER + 128 * 12:010x} 0 3")
                trace.cycle += 10
            trace.record(0, 12, 1)
            trace.record(0, 12, 2)
            trace.done()
            return " ".join(trace.check())

        self.assertEqual(missed(2), "")
        self.assertIn("with 1 other requests of the line waiting", missed(3))

    def test_region_overflow(self):
        trace = TraceBuilder()
        trace.fill_window(0, range(4))
        trace.done()
        errors = trace.check(spec(luma_sectors=24))
        self.assertIn("region has 24", " ".join(errors))

    def test_window_stuck_after_pause(self):
        trace = TraceBuilder()
        trace.fill_window(0, range(4))
        trace.fill_window(1, range(2))
        trace.request(0, 3, 0, WIDTH)
        trace.request(0, 4, 0, WIDTH, gap=5000)
        trace.done()
        errors = trace.check()
        self.assertIn("never read", " ".join(errors))
        trace = TraceBuilder()
        trace.fill_window(0, range(4))
        trace.fill_window(1, range(2))
        trace.request(0, 3, 0, WIDTH)
        trace.fill_window(0, range(4, 6))
        trace.request(0, 4, 0, WIDTH, gap=5000)
        trace.done()
        self.assertEqual(trace.check(), [])

    def test_named_pause(self):
        def paused(gap, header=True):
            trace = TraceBuilder()
            trace.fill_window(0, range(4))
            trace.fill_window(1, range(2))
            trace.request(0, 3, 0)
            if header:
                trace.header_row(0, 4)
                trace.header_row(0, 5)
            for row in (4, 5):
                for col in range(WIDTH):
                    trace.record(0, row, col)
            trace.request(0, 4, 0, gap=gap)
            trace.done()
            job_spec = spec()
            job_spec.settle_expect = ((0, 3, 0),)
            return " ".join(trace.check(job_spec))

        self.assertEqual(paused(5000), "")
        self.assertIn("too short for the pause rule", paused(100))
        self.assertIn("header row (0, 4) not read", paused(5000, header=False))

    def test_skip_restarts_prefetch(self):
        trace = TraceBuilder()
        trace.fill_window(0, range(4))
        trace.fill_window(1, range(2))
        trace.request(0, 12, 0, WIDTH)
        trace.fill_window(0, range(11, 15))
        trace.done()
        self.assertEqual(trace.check(), [])
        trace.header_row(0, 6)
        self.assertIn("header row (0, 6)", " ".join(trace.check()))

    def test_counters(self):
        sectors = 2 * (4 * WIDTH + 2 * WIDTH + WIDTH)
        good = {"SECTORS_READ": sectors, "RECORD_READS": 7 * WIDTH, "HEADER_READS": 7, "TILES_HIT": 2 * WIDTH}
        trace = clean_trace()
        trace.done(good)
        self.assertEqual(trace.check(counters=True), [])
        for name, value in (("SECTORS_READ", sectors + 1), ("HEADER_READS", 6), ("TILES_HIT", 2 * WIDTH - 1)):
            trace = clean_trace()
            trace.done(dict(good, **{name: value}))
            errors = trace.check(counters=True)
            self.assertEqual(len(errors), 1, (name, errors))
        trace = clean_trace()
        trace.done(dict(good, TILES_HIT=0, TILES_MISSED=2 * WIDTH))
        self.assertEqual(trace.check(counters=True), [])

    def test_record_write_sectors(self):
        job_spec = spec()
        job_spec.exact_writes = True
        job_spec.target_sectors = 5
        trace = clean_trace()
        trace.lines.append(f"W {trace.cycle} {TARGET[2]:010x} 5 0")
        trace.lines.append(f"W {trace.cycle + 1} {TARGET[3] + 256:010x} 3 1")
        trace.done()
        self.assertEqual(trace.check(job_spec), [])
        job_spec.target_sectors = 4
        self.assertIn("sectors of record writes", " ".join(trace.check(job_spec)))

    def test_hit_latency(self):
        job_spec = spec()
        job_spec.hit_latency = (24, 40)
        trace = TraceBuilder()
        trace.fill_window(0, range(4))
        trace.fill_window(1, range(2))
        trace.request(0, 0, 0, gap=1000)
        trace.lines.append(f"B {trace.cycle + 10}")
        trace.request(0, 0, 1, gap=100)
        trace.lines.append(f"B {trace.cycle + 30}")
        trace.done()
        self.assertIn("worst 40 cycles", " ".join(trace.check(job_spec)))

    def test_hit_latency_after_miss_below_window(self):
        job_spec = spec()
        job_spec.hit_latency = (24, 40)
        trace = TraceBuilder()
        trace.fill_window(0, range(4))
        trace.fill_window(1, range(2))
        for gap in (1000, 0, 0, 0):
            trace.request(0, 12, 0, gap=gap)
            trace.lines.append(f"B {trace.cycle + 300}")
        trace.lines.append(f"R {trace.cycle} {LUMA_HEADER + 128 * 12:010x} 0 3")
        trace.cycle += 10
        trace.record(0, 12, 0)
        trace.cycle += 1000
        trace.fill_window(0, range(11, 15))
        trace.request(0, 12, 0, gap=50)
        trace.lines.append(f"B {trace.cycle + 39}")
        trace.request(0, 13, 1, gap=1000)
        trace.lines.append(f"B {trace.cycle + 7}")
        trace.done()
        self.assertEqual(trace.check(job_spec), [])

    def test_counters_missing(self):
        trace = clean_trace()
        trace.done()
        self.assertIn("counters not read", " ".join(trace.check(counters=True)))

    def test_reset_splits_jobs(self):
        trace = clean_trace()
        trace.lines.append(f"reset {trace.cycle}")
        trace.cycle += 100
        trace.lines.append(f"arm 0 {trace.cycle}")
        trace.fill_window(0, range(4))
        trace.done()
        self.assertEqual(trace.check(), [])

    def test_verify_read(self):
        job_spec = spec()
        job_spec.verify = {(0, 4, 2): 3}
        trace = clean_trace()
        trace.request(0, 4, 2)
        trace.record(0, 4, 2, beats=6)
        trace.done()
        self.assertEqual(trace.check(job_spec), [])
        trace.record(0, 4, 2, beats=6)
        self.assertIn("verify read of tile (0, 4, 2)", " ".join(trace.check(job_spec)))

    def test_header_row_late_lookup(self):
        # The next codec read's first beat bounds the lookup that moved the window
        def late_trace(delay):
            trace = TraceBuilder()
            trace.fill_window(0, range(4))
            trace.fill_window(1, range(2))
            trace.request(0, 3, 0)
            trace.request(0, 5, 0)
            trace.lines.append(f"B {trace.cycle}")
            trace.lines.append(f"B {trace.cycle + 1}")
            trace.request(0, 6, 0)
            moved = trace.cycle
            trace.request(0, 6, 1)
            trace.lines.append(f"B {moved + 20}")
            trace.lines.append(f"B {moved + 400}")
            trace.cycle = moved + delay
            trace.header_row(0, 4)
            trace.cycle = moved + 1000
            trace.done()
            return trace.check()

        self.assertNotIn("header row (0, 4)", " ".join(late_trace(300)))
        self.assertIn("header row (0, 4) read", " ".join(late_trace(500)))

    def test_record_fill_late_lookup(self):
        # A fill is taken as one while the lookup that moves its row out may
        # still be pending, up to the next codec read's first beat
        def late_trace(delay):
            trace = TraceBuilder()
            trace.fill_window(0, range(4))
            trace.fill_window(1, range(2))
            trace.request(0, 3, 0)
            trace.request(0, 5, 0)
            trace.header_row(0, 4)
            trace.lines.append(f"B {trace.cycle}")
            trace.lines.append(f"B {trace.cycle + 1}")
            trace.request(0, 6, 0)
            moved = trace.cycle
            trace.request(0, 6, 1)
            trace.lines.append(f"B {moved + 20}")
            trace.lines.append(f"B {moved + 400}")
            trace.cycle = moved + delay
            trace.record(0, 4, 2)
            trace.cycle = moved + 1000
            trace.done()
            return trace.check()

        self.assertNotIn("tile (0, 4, 2)", " ".join(late_trace(300)))
        self.assertIn("tile (0, 4, 2)", " ".join(late_trace(500)))

    def append_clean_job(self, trace, index, shift):
        trace.lines.append(f"arm {index} {shift}")
        for line in clean_trace().lines[1:]:
            fields = line.split()
            if fields[0] == "C":
                fields[1], fields[2] = str(index), str(int(fields[2]) + shift)
            else:
                fields[1] = str(int(fields[1]) + shift)
            trace.lines.append(" ".join(fields))
        trace.lines.append(f"done {index} {int(trace.lines[-1].split()[1]) + 100}")

    def test_aborted_job(self):
        # Job 0 is aborted after a few reads, job 1 of the shadow is dropped
        # and job 2 runs the clean trace
        trace = TraceBuilder()
        trace.fill_window(0, range(2))
        trace.request(0, 0, 0, WIDTH)
        shift = trace.cycle + 100
        self.append_clean_job(trace, 2, shift)
        jobs = [spec(), spec(), spec()]
        for index, job_spec in enumerate(jobs):
            job_spec.index = index
        checker = readtrace.Checker(jobs, readtrace.parse_trace(trace.lines), counters=False)
        checker.run()
        self.assertEqual(checker.errors, [])
        self.assertEqual(checker.aborted, {0})
        self.assertEqual(jobs[2].first_cycle, shift)

    def test_armed_job_dropped_by_abort(self):
        # Job 1 is armed behind job 0, which is then aborted and still reads
        # until abort_done. The abort drops job 1, so those reads are job 0's
        # although they follow the arm of job 1, whose buffers lie elsewhere.
        trace = TraceBuilder()
        trace.fill_window(0, range(2))
        trace.request(0, 0, 0, WIDTH)
        trace.lines.append(f"arm 1 {trace.cycle}")
        trace.cycle += 50
        late_read = trace.cycle
        trace.header_row(0, 2)
        shift = trace.cycle + 100
        self.append_clean_job(trace, 2, shift)
        jobs = [spec(), spec(), spec()]
        for index, job_spec in enumerate(jobs):
            job_spec.index = index
        jobs[1].reference_bases = (0x7000_0000, 0x7010_0000, 0x7100_0000, 0x7200_0000)
        checker = readtrace.Checker(jobs, readtrace.parse_trace(trace.lines), counters=False)
        checker.run()
        self.assertEqual(checker.errors, [])
        self.assertEqual([access.job for access in checker.classified if access.cycle == late_read], [0])
        self.assertEqual(jobs[2].first_cycle, shift)

    def test_restart(self):
        # The same job armed again after a restart mark is checked on its
        # own, and a stray read there is found
        def twice(stray_read):
            first = clean_trace()
            first.done()
            second = clean_trace()
            if stray_read:
                second.record(0, 9, 0)
            second.done()
            shift = first.cycle + 100
            lines = first.lines + [f"restart {shift}"]
            for line in second.lines:
                fields = line.split()
                index = 2 if fields[0] in ("arm", "done", "C") else 1
                fields[index] = str(int(fields[index]) + shift)
                lines.append(" ".join(fields))
            checker = readtrace.Checker([spec()], readtrace.parse_trace(lines), counters=False)
            checker.run()
            return checker.errors

        self.assertEqual(twice(False), [])
        self.assertNotEqual(twice(True), [])

if __name__ == "__main__":
    unittest.main()
