"""Ring tier: windows, retirement, region occupancy and the DRAM reads and
counters that do not depend on timing."""

from dataclasses import dataclass, field

from . import codec

RING_SECTORS = 8192
SKIP_READS = 4
HEADER_ROW_BEATS = 8
PLANES = (codec.PLANE_LUMA, codec.PLANE_CHROMA)


class Window:
    """One plane's window. Rows first to first + rows - 1 are in it, clipped
    to the plane's height."""

    def __init__(self, rows, trailing, height):
        if not 1 <= rows or not 0 <= trailing < rows:
            raise ValueError(f"window of {rows} rows with {trailing} trailing rows")
        self.rows = rows
        self.trailing = trailing
        self.height = height
        self.first = 0
        self.below = 0

    def end(self):
        return min(self.first + self.rows, self.height)

    def span(self):
        return range(self.first, self.end())

    def inside(self, row):
        return self.first <= row < self.first + self.rows

    def request(self, row):
        """Apply one tile request. Returns the rows it retires."""
        if not 0 <= row < self.height:
            raise ValueError(f"row {row} outside a plane of {self.height} rows")
        move = False
        if self.inside(row):
            self.below = 0
            move = row - self.trailing > self.first
        elif row >= self.first + self.rows:
            self.below += 1
            move = self.below == SKIP_READS
        if not move:
            return range(0)
        retired = range(self.first, min(row - self.trailing, self.end()))
        self.first = row - self.trailing
        self.below = 0
        return retired


@dataclass
class Step:
    """One tile request and what it did to its plane's window."""

    plane: int
    row: int
    col: int
    first: int
    inside: bool
    retired: range
    entered: range


@dataclass
class Residency:
    """Steps at which a row entered and left its window (None: never, or
    still in it at the end)."""

    enter: int
    leave: int = None


@dataclass
class JobTiering:
    """Tiering of one job. sectors maps (plane, row, col) to the record's
    sector count, or to None when its header is not valid for the job."""

    width_tiles: int
    height_rows: int
    window: tuple
    luma_sectors: int
    sectors: dict
    steps: list = field(default_factory=list)
    residency: dict = field(default_factory=dict)

    def __post_init__(self):
        heights = (self.height_rows, self.height_rows // 2)
        self.windows = [Window(self.window[0], self.window[1], heights[0]),
                        Window(self.window[2], self.window[3], heights[1])]
        self.region = (self.luma_sectors, RING_SECTORS - self.luma_sectors)
        for plane in PLANES:
            for row in self.windows[plane].span():
                self.residency[(plane, row)] = Residency(-1)

    def heights(self):
        return (self.windows[0].height, self.windows[1].height)

    def request(self, plane, row, col):
        window = self.windows[plane]
        before = window.end()
        retired = window.request(row)
        entered = range(max(before, window.first), window.end())
        index = len(self.steps)
        for gone in retired:
            self.residency[(plane, gone)].leave = index
        for new in entered:
            self.residency[(plane, new)] = Residency(index)
        step = Step(plane, row, col, window.first, window.inside(row), retired, entered)
        self.steps.append(step)
        return step

    def run(self, requests):
        for plane, row, col in requests:
            self.request(plane, row, col)
        return self

    def row_sectors(self, plane, row):
        return sum(self.sectors.get((plane, row, col)) or 0 for col in range(self.width_tiles))

    def occupancy(self, plane, first=None):
        """Sectors of every valid record of the window starting at first."""
        window = self.windows[plane]
        first = window.first if first is None else first
        return sum(self.row_sectors(plane, row) for row in range(first, min(first + window.rows, window.height)))

    def fill_prefix(self, plane, first=None):
        """Tiles of the window, in raster order, whose records fit in the
        plane's region together with every valid record before them."""
        window = self.windows[plane]
        first = window.first if first is None else first
        tiles = []
        used = 0
        for row in range(first, min(first + window.rows, window.height)):
            for col in range(self.width_tiles):
                count = self.sectors.get((plane, row, col))
                if count is None:
                    continue
                if used + count > self.region[plane]:
                    return tiles
                used += count
                tiles.append((plane, row, col))
        return tiles

    def entered_rows(self, plane):
        return sorted(row for p, row in self.residency if p == plane)

    def freed(self, plane):
        """Sectors freed by the rows that retired at each step."""
        return [sum(self.row_sectors(plane, row) for row in step.retired) if step.plane == plane else 0
                for step in self.steps]

    def leaked(self):
        """Sectors still held at the end of the job, which the job switch
        frees because the ring is emptied at job start."""
        return {plane: self.occupancy(plane) for plane in PLANES}

    def requests_by_tile(self):
        counts = {}
        for step in self.steps:
            tile = (step.plane, step.row, step.col)
            counts[tile] = counts.get(tile, 0) + 1
        return counts

    def outside_requests(self):
        """Requests whose tile lies outside its window even after the
        request's own update. Each is a miss or a known fault."""
        return sum(1 for step in self.steps if not step.inside)

    def counter_bounds(self):
        """Bounds of the counters that the job adds, as (low, high) pairs.
        Verify reads and retried fills of faulted tiles are not included."""
        requests = len(self.steps)
        valid = {tile for tile, count in self.sectors.items() if count is not None}
        fillable = [tile for tile in valid if (tile[0], tile[1]) in self.residency]
        requested = self.requests_by_tile()
        max_reads = len(fillable) + requests
        max_sectors = sum(self.sectors[tile] for tile in fillable)
        max_sectors += sum(count * (self.sectors.get(tile) or 0) for tile, count in requested.items())
        header_rows = len(self.residency)
        return {
            "TILES": (requests, requests),
            "TILES_HIT+TILES_MERGED": (0, sum(count for tile, count in requested.items() if tile in fillable)),
            "TILES_MISSED+TILES_FAULTED": (self.outside_requests(), requests),
            "RECORD_READS": (0, max_reads),
            "SECTORS_READ": (0, max_sectors),
            "HEADER_READS": (0, header_rows + requests),
        }


def sectors_from_headers(headers, reference_tag, depth):
    """Sector counts of the tiles whose header is valid for a reference
    read, None for the others. headers maps (plane, row, col) to a 16-bit
    header."""
    result = {}
    for tile, header in headers.items():
        if header is None or codec.check_header(header, reference_tag, depth) is not None:
            result[tile] = None
        else:
            result[tile] = codec.parse_header(header)["sectors"]
    return result
