"""Top-level read trace against the tiering model: the DRAM reads and
counters of each job that do not depend on timing."""

from dataclasses import dataclass, field

from . import tiering

HEADER_SPAN = 512 * 128
DATA_SPAN = 512 * 16384

# Cycles between an address handshake and the counter or window update
# that it causes, and between a retirement and the last fill that the
# prefetch pipeline can still issue for the row
COUNT_LAG = 8
RETIRE_LAG = 64

# A fill issued this long before a codec read has landed in the ring
LANDED = 600

# Read trackers of the fetch engine
TRACKERS = 32

COUNTERS = {0x140: "SECTORS_WRITTEN", 0x144: "SECTORS_READ", 0x148: "RECORD_READS", 0x14C: "HEADER_READS",
            0x150: "TILES_HIT", 0x154: "TILES_MERGED", 0x158: "TILES_MISSED", 0x15C: "TILES_FAULTED"}


@dataclass
class Access:
    cycle: int
    address: int
    length: int
    ident: int
    kind: str = "other"
    job: int = -1
    plane: int = -1
    row: int = -1
    col: int = -1

    def beats(self):
        return self.length + 1


@dataclass
class Trace:
    armed: dict = field(default_factory=dict)
    done: dict = field(default_factory=dict)
    resets: list = field(default_factory=list)
    codec: list = field(default_factory=list)
    first_beats: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)


def parse_trace(lines):
    trace = Trace()
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "arm":
            trace.armed.setdefault(int(fields[1]), []).append(int(fields[2]))
        elif kind == "done":
            trace.done.setdefault(int(fields[1]), []).append(int(fields[2]))
        elif kind in ("reset", "restart"):
            # A restart arms the case's jobs again from the first one, and
            # the check takes what follows on its own, as after a reset
            trace.resets.append(int(fields[1]))
        elif kind == "C":
            trace.codec.append(tuple(int(x) for x in fields[1:7]))
        elif kind == "B":
            trace.first_beats.append(int(fields[1]))
        elif kind in ("R", "W"):
            access = Access(int(fields[1]), int(fields[2], 16), int(fields[3]), int(fields[4]))
            (trace.reads if kind == "R" else trace.writes).append(access)
        elif kind == "K":
            job, cycle, offset, value = int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16)
            trace.counters.setdefault(job, {})[COUNTERS[offset]] = (cycle, value)
        else:
            raise ValueError(f"trace line {number}: {line.strip()!r}")
    return trace


@dataclass
class JobSpec:
    """What the checker needs of one job, from the case."""

    index: int
    depth: int
    width_tiles: int
    height_rows: int
    window: tuple
    luma_sectors: int
    reference_bases: tuple
    target_bases: tuple
    sectors: dict
    target_sectors: int
    exact_writes: bool
    faulted: set
    hit_latency: tuple = None
    decode_faulted: set = field(default_factory=set)
    verify: dict = field(default_factory=dict)
    settle_expect: tuple = ()
    verify_limit: int = 0
    read_timeout: int = None
    model: tiering.JobTiering = None
    start: int = 0
    end: int = 0


def classify_read(access, jobs):
    """Kind and tile of a DRAM read from its address, and the job it
    belongs to (the one whose reference buffers hold it and that was running
    at the time)."""
    for spec in sorted(jobs, key=lambda spec: spec.end):
        if not spec.start <= access.cycle <= spec.end:
            continue
        for plane in tiering.PLANES:
            offset = access.address - spec.reference_bases[plane]
            if 0 <= offset < HEADER_SPAN:
                access.job, access.plane, access.row = spec.index, plane, offset // 128
                if offset % 128 == 0 and access.beats() == tiering.HEADER_ROW_BEATS:
                    access.kind = "header_row"
                elif access.beats() == 1:
                    access.kind = "header_line"
                    access.col = offset % 128 // 2
                return access
            offset = access.address - spec.reference_bases[2 + plane]
            if 0 <= offset < DATA_SPAN:
                access.job, access.plane = spec.index, plane
                access.row, access.col = offset // 16384, offset % 16384 // 256
                if offset % 256 == 0:
                    access.kind = "record"
                return access
    return access


def is_record_write(access, jobs):
    return any(0 <= access.address - spec.target_bases[2 + plane] < DATA_SPAN for spec in jobs
               for plane in tiering.PLANES)


class Checker:
    def __init__(self, specs, trace, counters=True, settle_base=2000, read_latency=250):
        self.specs = {spec.index: spec for spec in specs}
        self.trace = trace
        self.counters = counters
        self.settle_base = settle_base
        self.read_latency = read_latency
        self.errors = []
        self.notes = []
        self.classified = []
        self.aborted = set()

    def error(self, text):
        self.errors.append(text)

    # Segments between resets

    def segments(self):
        edges = [0] + sorted(self.trace.resets) + [1 << 62]
        return list(zip(edges[:-1], edges[1:]))

    def run(self):
        for low, high in self.segments():
            # A job cut off by a reset still owns its reads, but is not checked
            def within(marks, index):
                return next((cycle for cycle in marks.get(index, []) if low <= cycle < high), None)

            running = [spec for spec in self.specs.values() if within(self.trace.armed, spec.index) is not None]
            jobs = [spec for spec in running if within(self.trace.done, spec.index) is not None]

            # A job with no end that is followed by another arm was aborted,
            # or dropped by an abort. An arm written while a job or its abort
            # runs is dropped, so a later job that has an end was armed after
            # abort_done, and its arm bounds the aborted job's accesses. The
            # trace has no abort mark, so a job armed in between may have been
            # dropped or aborted, and either way it is not checked.
            arms = sorted(within(self.trace.armed, spec.index) for spec in running)
            completed_arms = sorted(within(self.trace.armed, spec.index) for spec in jobs)
            for spec in running:
                spec.start = within(self.trace.armed, spec.index)
                spec.aborted = False
                if spec in jobs:
                    spec.end = within(self.trace.done, spec.index)
                else:
                    spec.aborted = any(cycle > spec.start for cycle in arms)
                    spec.end = next((cycle for cycle in completed_arms if cycle > spec.start), high)
                    if spec.aborted:
                        self.aborted.add(spec.index)
            for spec in running:
                previous = [other.end for other in running
                            if other.index < spec.index and (other in jobs or other.aborted)]
                spec.first_cycle = max([spec.start] + previous)
            reads = [classify_read(access, running) for access in self.trace.reads if low <= access.cycle < high]
            self.classified += reads
            writes = [access for access in self.trace.writes if low <= access.cycle < high]
            # Reads return in AR order, so the k-th first beat is the k-th read's
            codec = sorted((entry for entry in self.trace.codec if low <= entry[1] < high), key=lambda e: e[1])
            beats = sorted(cycle for cycle in self.trace.first_beats if low <= cycle < high)
            codec = [entry + (beats[k] - entry[1] if k < len(beats) else None,) for k, entry in enumerate(codec)]
            for access in reads:
                if access.job < 0 or access.kind == "other":
                    self.error(f"DRAM read at cycle {access.cycle}: {access.beats()} beats at {access.address:010x} "
                               "is no header row, miss header or record read of a running job")
            for spec in sorted(jobs, key=lambda spec: spec.index):
                self.check_job(spec, [a for a in reads if a.job == spec.index],
                               [c for c in codec if c[0] == spec.index])
            for spec in jobs:
                self.check_writes(spec, writes)
            if self.counters:
                self.check_counters(jobs, running, reads, writes, codec)
        return not self.errors

    # One job

    def requests(self, codec):
        """Tile requests in AR order, each with its AR cycle."""
        result = []
        for _, cycle, plane, row, col, tiles, _ in sorted(codec, key=lambda entry: entry[1]):
            result += [((plane, row, col + t), cycle) for t in range(tiles)]
        return result

    def check_job(self, spec, reads, codec):
        model = tiering.JobTiering(spec.width_tiles, spec.height_rows, spec.window, spec.luma_sectors, spec.sectors)
        spec.model = model
        requests = self.requests(codec)
        for tile, _ in requests:
            model.request(*tile)
        cycles = [cycle for _, cycle in requests]
        name = f"job {spec.index}"

        # A window moves at the lookup of a request, which comes before the
        # data of its codec read and so before the first beat of the next
        # read. The AR cycle is the earliest the move can happen.
        ordered = sorted(codec, key=lambda entry: entry[1])
        lookups = []
        for index, entry in enumerate(ordered):
            following = ordered[index + 1] if index + 1 < len(ordered) else None
            if following is None:
                bound = spec.end
            elif following[6] is None:
                bound = entry[1]
            else:
                bound = following[1] + following[6]
            lookups += [bound] * entry[5]

        def step_cycle(step):
            return spec.first_cycle if step < 0 else cycles[step]

        # A row leaves its window no earlier than the AR of the read that
        # moves it and no later than that read's lookup bound
        def resident(plane, row, cycle, lag, latest=False):
            stay = model.residency.get((plane, row))
            if stay is None or cycle < step_cycle(stay.enter):
                return False
            if stay.leave is None:
                return True
            return cycle <= (lookups[stay.leave] if latest else cycles[stay.leave]) + lag

        # Header rows: rows of the window only, once each
        rows_read = {}
        for access in reads:
            if access.kind != "header_row":
                continue
            key = (access.plane, access.row)
            rows_read[key] = rows_read.get(key, 0) + 1
            if access.row >= model.heights()[access.plane]:
                self.error(f"{name}: header row {key} read at cycle {access.cycle} lies outside the frame")
            elif key not in model.residency:
                self.error(f"{name}: header row {key} read at cycle {access.cycle}, a row that never enters "
                           "the window")
            elif model.residency[key].leave is not None and \
                    access.cycle > lookups[model.residency[key].leave] + RETIRE_LAG:
                self.error(f"{name}: header row {key} read at cycle {access.cycle}, after the row left the window")
        for key, count in rows_read.items():
            if count > 1:
                self.error(f"{name}: header row {key} read {count} times")

        # Miss header lines follow a request of one of their tiles
        first_request = {}
        for tile, cycle in requests:
            first_request.setdefault(tile, cycle)
        for access in reads:
            if access.kind == "header_line":
                tiles = [(access.plane, access.row, access.col + h) for h in range(8)]
                if not any(first_request.get(tile, access.cycle) < access.cycle for tile in tiles):
                    self.error(f"{name}: miss header read of plane {access.plane} row {access.row} "
                               f"cols {access.col} to {access.col + 7} at cycle {access.cycle} with no request")

        # Record reads: length from the header, one fill per residency, and
        # every other read after a request of its own
        by_tile = {}
        for access in reads:
            if access.kind == "record":
                by_tile.setdefault((access.plane, access.row, access.col), []).append(access)
        request_cycles = {}
        for tile, cycle in requests:
            request_cycles.setdefault(tile, []).append(cycle)
        # Every record read comes after a read of its header
        header_cycles = {}
        for access in reads:
            if access.kind == "header_row":
                for col in range(spec.width_tiles):
                    header_cycles.setdefault((access.plane, access.row, col), access.cycle)
            elif access.kind == "header_line":
                for col in range(access.col, access.col + 8):
                    key = (access.plane, access.row, col)
                    header_cycles[key] = min(header_cycles.get(key, access.cycle), access.cycle)
        for tile, accesses in sorted(by_tile.items()):
            first = min(a.cycle for a in accesses)
            if tile not in spec.faulted and header_cycles.get(tile, first) >= first:
                self.error(f"{name}: record of tile {tile} read at cycle {first} before any read of its header")

        self.check_miss_lines(spec, model, requests, reads, by_tile)

        # A verify read has the length that the prefix implies and follows
        # a request of its tile
        fills = []
        misses = 0
        spec.faulted_reads = 0
        spec.verify_reads = 0
        spec.verify_sectors = 0
        for tile, accesses in sorted(by_tile.items()):
            if tile in spec.faulted:
                spec.faulted_reads += len(accesses)
                continue
            count = spec.sectors.get(tile)
            if count is None:
                self.error(f"{name}: record of tile {tile} read at cycle {accesses[0].cycle} with no valid header")
                continue
            implied = spec.verify.get(tile)
            if implied is not None:
                verifies = [a for a in accesses if a.beats() == 2 * implied]
                accesses = [a for a in accesses if a.beats() != 2 * implied]
                before = sorted(request_cycles.get(tile, []))
                for rank, access in enumerate(sorted(verifies, key=lambda a: a.cycle), 1):
                    if sum(1 for c in before if c < access.cycle) < rank:
                        self.error(f"{name}: verify read of tile {tile} at cycle {access.cycle} with "
                                   f"{len(before)} requests before it")
                        break
                if verifies:
                    self.notes.append(f"{name}: tile {tile} verify reads at cycles "
                                      f"{', '.join(str(a.cycle) for a in verifies)}")
                if spec.verify_limit and len(verifies) > spec.verify_limit:
                    self.error(f"{name}: tile {tile} has {len(verifies)} verify reads (cycles "
                               f"{', '.join(str(a.cycle) for a in verifies)}), the case allows "
                               f"{spec.verify_limit} per tile and job")
                spec.verify_reads += len(verifies)
                spec.verify_sectors += implied * len(verifies)
                if not accesses:
                    continue
            for access in accesses:
                if access.beats() != 2 * count:
                    self.error(f"{name}: record of tile {tile} read with {access.beats()} beats at cycle "
                               f"{access.cycle}, the header gives {count} sectors")
            fill = next((a for a in sorted(accesses, key=lambda a: a.cycle)
                         if resident(tile[0], tile[1], a.cycle, RETIRE_LAG, latest=True)), None)
            if fill is not None:
                fills.append((fill, tile, count))
            needing = sorted(a.cycle for a in accesses if a is not fill)
            before = sorted(request_cycles.get(tile, []))
            for rank, cycle in enumerate(needing, 1):
                if sum(1 for c in before if c < cycle) < rank:
                    self.error(f"{name}: tile {tile} record read {len(accesses)} times (cycles "
                               f"{', '.join(str(a.cycle) for a in accesses)}) with "
                               f"{len(before)} requests, more than one fill and one read per miss")
                    break
            misses += len(needing)
        spec.min_misses = misses
        spec.fills = len(fills)
        spec.record_reads = sum(len(accesses) for accesses in by_tile.values())
        if not spec.faulted:
            bounds = model.counter_bounds()
            totals = {"RECORD_READS": spec.record_reads,
                      "SECTORS_READ": sum(a.beats() // 2 for accesses in by_tile.values() for a in accesses),
                      "HEADER_READS": sum(1 for a in reads if a.kind in ("header_row", "header_line"))}
            for counter, value in totals.items():
                low, high = bounds[counter]
                high += {"RECORD_READS": spec.verify_reads, "SECTORS_READ": spec.verify_sectors}.get(counter, 0)
                if not low <= value <= high:
                    self.error(f"{name}: {value} {counter} in the trace, the model allows {low} to {high}")

        # Region: sectors of the fills of rows still in the window never
        # exceed the plane's region
        for plane in tiering.PLANES:
            live = []
            for cycle, tile, count in sorted((fill.cycle, tile, count) for fill, tile, count in fills
                                             if tile[0] == plane):
                live = [entry for entry in live if resident(plane, entry[0][1], cycle, 0)] + [(tile, count)]
                held = sum(count for _, count in live)
                if held > model.region[plane]:
                    self.error(f"{name}: plane {plane} holds {held} sectors of window rows after the fill at "
                               f"cycle {cycle}, its region has {model.region[plane]}")
                    break

        self.check_settle(spec, model, requests, by_tile, [a for a in reads if a.kind == "header_row"])
        if spec.hit_latency:
            landed = {tile: fill.cycle for fill, tile, _ in fills}
            records = {tile: [a.cycle for a in accesses] for tile, accesses in by_tile.items()}
            self.check_hit_latency(spec, codec, landed, records, resident)
        self.notes.append(
            f"{name}: {len(requests)} tile requests, window first rows luma {model.windows[0].first} chroma "
            f"{model.windows[1].first}, {sum(len(range(s.retired.start, s.retired.stop)) for s in model.steps)} "
            f"rows retired, {len(rows_read)} header rows read of {len(model.residency)} entered, "
            f"{len(fills)} fills, {misses} record reads beyond the fills, {spec.settle_checks} pauses long "
            "enough to check the fill")

    def check_miss_lines(self, spec, model, requests, reads, by_tile):
        """A request outside its window misses, and it reads its tile's miss
        header line at most once between its AR and the tile's record read,
        unless that header read failed or timed out."""
        name = f"job {spec.index}"
        line_reads = {}
        for access in reads:
            if access.kind == "header_line":
                line_reads.setdefault((access.plane, access.row, access.col), []).append(access.cycle)
        for cycles in line_reads.values():
            cycles.sort()

        # Every request runs from its AR to the first record read of its
        # tile with the header's length that follows it, if there is one
        spans = []
        for (tile, cycle), step in zip(requests, model.steps):
            count = spec.sectors.get(tile)
            record = None
            if count is not None:
                record = min((a.cycle for a in by_tile.get(tile, []) if a.cycle > cycle and a.beats() == 2 * count),
                             default=None)
            line = (tile[0], tile[1], tile[2] - tile[2] % 8)
            spans.append((tile, line, cycle, record, not step.inside and tile not in spec.faulted
                          and count is not None))
        misses = [span for span in spans if span[4]]

        for index, (tile, line, start, record, missed) in enumerate(spans):
            if not missed or record is None:
                continue
            within = [c for c in line_reads.get(line, []) if start < c < record]
            # A header read that the next one follows by a whole read timeout
            # may have timed out, so it does not count
            if spec.read_timeout:
                counted = [c for c, later in zip(within, within[1:] + [None])
                           if later is None or later - c < spec.read_timeout]
            else:
                counted = within
            # Other requests of the same line that wait at the same time may
            # each read the line once
            others = sum(1 for k, (_, other_line, other_start, other_record, _) in enumerate(spans)
                         if k != index and other_line == line and other_start < record
                         and (start < other_start if other_record is None else other_record > start))
            if len(counted) > 1 + others:
                self.error(f"{name}: tile {tile} missed at cycle {start} and its miss header line (plane "
                           f"{line[0]} row {line[1]} cols {line[2]} to {line[2] + 7}) was read {len(within)} times "
                           f"(cycles {', '.join(str(c) for c in within)}) before its record read at cycle "
                           f"{record}, with {others} other requests of the line waiting, so once per request "
                           "at most")

        # How many misses were waiting at once, and on how many header lines
        waiting = [(start, record, line) for _, line, start, record, _ in misses if record is not None]
        if not waiting:
            return
        peak, peak_cycle, peak_lines = 0, None, 0
        for start, _, _ in waiting:
            open_spans = [span for span in waiting if span[0] <= start < span[1]]
            if len(open_spans) > peak:
                peak, peak_cycle = len(open_spans), start
                peak_lines = len({span[2] for span in open_spans})
        missed_lines = {line for _, line, _, _, _ in misses}
        total = sum(len(line_reads.get(line, [])) for line in missed_lines)
        self.notes.append(f"{name}: {len(misses)} requests outside the windows, up to {peak} misses waiting at "
                          f"once (cycle {peak_cycle}) on {peak_lines} distinct header lines, {total} miss header "
                          f"reads of their {len(missed_lines)} lines")

    def check_settle(self, spec, model, requests, by_tile, header_reads):
        """After a codec pause long enough, every tile of the window that
        fits in the region has been read."""
        name = f"job {spec.index}"
        replay = tiering.JobTiering(spec.width_tiles, spec.height_rows, spec.window, spec.luma_sectors, spec.sectors)
        edges = [spec.first_cycle] + [cycle for _, cycle in requests] + [None]
        checked = 0
        applied = {}
        header_rows = {}
        for access in header_reads:
            header_rows.setdefault((access.plane, access.row), []).append(access.cycle)
        for index in range(len(edges) - 1):
            if index > 0:
                replay.request(*requests[index - 1][0])
            start, end = edges[index], edges[index + 1]
            if end is None:
                break
            if end - start < self.settle_base:
                continue
            for plane in tiering.PLANES:
                tiles = [tile for tile in replay.fill_prefix(plane) if tile not in spec.faulted]
                beats = sum(2 * spec.sectors[tile] for tile in tiles) + 8 * model.windows[plane].rows
                # Each read holds a tracker for at least the DRAM latency
                issue = -(-(len(tiles) + model.windows[plane].rows) // TRACKERS) * self.read_latency
                if end - start < self.settle_base + max(2 * beats, issue):
                    continue
                checked += 1
                applied[(index, plane)] = (start, end, sorted({tile[1] for tile in replay.fill_prefix(plane)}))
                missing = [tile for tile in tiles
                           if not any(a.cycle < end for a in by_tile.get(tile, []))]
                if missing:
                    self.error(f"{name}: after a pause from cycle {start} to {end}, {len(missing)} tiles of "
                               f"the plane {plane} window at row {replay.windows[plane].first} were never read, "
                               f"first {missing[0]}")
        spec.settle_checks = checked

        # Pauses that the case names must be long enough for the rule, and
        # the header rows of the filled rows must be read within them
        for plane, row, col in spec.settle_expect:
            tile = (plane, row, col)
            index = next((k for k, (requested, _) in enumerate(requests) if requested == tile), None)
            if index is None:
                self.error(f"{name}: no request of tile {tile}, which the case names for a pause")
                continue
            start = requests[index][1]
            end = requests[index + 1][1] if index + 1 < len(requests) else None
            if (index + 1, plane) not in applied:
                length = "no later request" if end is None else f"{end - start} cycles"
                self.error(f"{name}: the pause after the request of tile {tile} at cycle {start} ({length}) "
                           "is too short for the pause rule, so the fill was not checked")
                continue
            _, _, rows = applied[(index + 1, plane)]
            for filled in rows:
                if not any(cycle < end for cycle in header_rows.get((plane, filled), [])):
                    self.error(f"{name}: header row {(plane, filled)} not read by the end of the pause after "
                               f"the request of tile {tile} (cycles {start} to {end})")
            self.notes.append(f"{name}: pause after the request of tile {tile} from cycle {start} to {end} "
                              f"checked, rows {rows} of plane {plane} filled")

    def check_hit_latency(self, spec, codec, landed, records, resident):
        """First-beat latency of the reads that the model knows are ring hits:
        every tile filled long before the read and its row still in the
        window."""
        name = f"job {spec.index}"
        latencies = []
        others = []

        # A miss read of a tile below the window can come before the window
        # reaches it, and the trace then takes it for the fill. Any record
        # read of the tile from LANDED cycles before the AR up to the first
        # beat makes the read a merge or a miss.
        def known_hit(tile, cycle, latency):
            if landed.get(tile, cycle) > cycle - LANDED:
                return False
            return not any(cycle - LANDED < read <= cycle + latency for read in records.get(tile, []))

        for _, cycle, plane, row, col, tiles, latency in codec:
            if latency is None:
                self.error(f"{name}: codec read at cycle {cycle} has no first beat in the trace")
                continue
            tiles_in = [(plane, row, col + t) for t in range(tiles)]
            if all(known_hit(tile, cycle, latency) and resident(plane, row, cycle, 0) for tile in tiles_in):
                latencies.append(latency)
            elif latency is not None:
                others.append(latency)
        if not latencies:
            self.error(f"{name}: no ring hit to measure")
            return
        latencies.sort()
        p99 = latencies[min(len(latencies) - 1, int(0.99 * len(latencies)))]
        mean = sum(latencies) / len(latencies)
        worst, limit99 = spec.hit_latency
        self.notes.append(f"{name}: ring-hit first-beat latency n={len(latencies)} mean={mean:.1f} p99={p99} "
                          f"worst={latencies[-1]} (limits {worst} worst, {limit99} p99), other reads n={len(others)} "
                          f"worst={max(others, default=0)}")
        if latencies[-1] > worst:
            self.error(f"{name}: ring-hit first-beat latency worst {latencies[-1]} cycles, {worst} allowed")
        if p99 > limit99:
            self.error(f"{name}: ring-hit first-beat latency p99 {p99} cycles, {limit99} allowed")

    def check_writes(self, spec, writes):
        """Sectors of the job's record writes against the model's records,
        when every tile is written once and no write is retried."""
        if not spec.exact_writes:
            return
        own = sum(a.beats() // 2 for a in writes
                  if any(0 <= a.address - spec.target_bases[2 + p] < DATA_SPAN for p in tiering.PLANES)
                  and spec.start <= a.cycle <= spec.end)
        if own != spec.target_sectors:
            self.error(f"job {spec.index}: {own} sectors of record writes, the model's records have "
                       f"{spec.target_sectors}")

    # Counters

    def check_counters(self, jobs, running, reads, writes, codec):
        record_writes = [a for a in writes if is_record_write(a, running)]
        records = [a for a in reads if a.kind == "record"]
        headers = [a for a in reads if a.kind in ("header_row", "header_line")]
        events = {
            "SECTORS_WRITTEN": [(a.cycle, a.beats() // 2) for a in record_writes],
            "SECTORS_READ": [(a.cycle, a.beats() // 2) for a in records],
            "RECORD_READS": [(a.cycle, 1) for a in records],
            "HEADER_READS": [(a.cycle, 1) for a in headers],
        }
        previous = None
        last_index = -1
        for spec in sorted(jobs, key=lambda spec: spec.index):
            # An aborted job has no snapshot of its own, so its tile
            # requests are counted in the next job's additions
            aborted = [other.index for other in running if other.aborted and last_index < other.index < spec.index]
            carried = sum(e[5] for e in codec if e[0] in aborted)
            last_index = spec.index
            snapshot = self.trace.counters.get(spec.index)
            name = f"job {spec.index}"
            if snapshot is None or len(snapshot) != len(COUNTERS):
                self.error(f"{name}: counters not read at the job end")
                previous = None
                continue
            for counter, stream in events.items():
                cycle, value = snapshot[counter]
                low = sum(n for c, n in stream if c <= cycle - COUNT_LAG)
                high = sum(n for c, n in stream if c <= cycle)
                if not low <= value <= high:
                    self.error(f"{name}: {counter} reads {value} at cycle {cycle}, the DRAM trace gives "
                               f"{low}" + ("" if low == high else f" to {high}"))

            # Tile requests of this job and the ones before it are all
            # counted, later ones only when their AR came first
            cycle = min(c for c, _ in snapshot.values())
            done_tiles = sum(e[5] for e in codec if 0 <= e[0] <= spec.index)
            later = sum(e[5] for e in codec if e[0] > spec.index and e[1] <= cycle)
            total = sum(snapshot[c][1] for c in ("TILES_HIT", "TILES_MERGED", "TILES_MISSED", "TILES_FAULTED"))
            if not done_tiles <= total <= done_tiles + later:
                self.error(f"{name}: TILES_HIT + TILES_MERGED + TILES_MISSED + TILES_FAULTED is {total}, "
                           f"{done_tiles} tile requests" + (f" and up to {later} of the next job" if later else ""))

            # Classification of this job's requests, when no request of the
            # next job can be in either snapshot
            clean = later == 0 and (previous is None or previous[1])
            if clean and spec.model is not None:
                delta = {c: snapshot[c][1] - (previous[0][c][1] if previous else 0) for c in COUNTERS.values()}
                bounds = spec.model.counter_bounds()
                requested = spec.model.requests_by_tile()
                # Only a tile that can be faulted is concealed at lookup
                faultable = spec.faulted | spec.decode_faulted | set(spec.verify)
                faulted_requests = sum(n for tile, n in requested.items()
                                       if tile in faultable or spec.sectors.get(tile) is None)
                hit_merge = delta["TILES_HIT"] + delta["TILES_MERGED"]
                miss_fault = delta["TILES_MISSED"] + delta["TILES_FAULTED"]
                checks = [
                    ("TILES_HIT + TILES_MERGED", hit_merge, 0, bounds["TILES_HIT+TILES_MERGED"][1] + carried),
                    ("TILES_MISSED + TILES_FAULTED", miss_fault, bounds["TILES_MISSED+TILES_FAULTED"][0],
                     len(spec.model.steps) + carried),
                    ("TILES_FAULTED", delta["TILES_FAULTED"], 0, faulted_requests + carried),
                    ("TILES_MISSED", delta["TILES_MISSED"], 0 if spec.faulted else spec.min_misses,
                     len(spec.model.steps) + carried),
                    ("Record reads", spec.record_reads, 0,
                     spec.fills + delta["TILES_MISSED"] + spec.faulted_reads + spec.verify_reads),
                ]
                for counter, value, low, high in checks:
                    if not low <= value <= high:
                        self.error(f"{name}: {counter} added {value}, the model allows {low} to {high}")
            previous = (snapshot, later == 0)
