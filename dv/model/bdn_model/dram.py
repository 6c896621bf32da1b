"""DRAM image of written frames: header buffers, data slots and expected reads."""

from dataclasses import dataclass

import numpy as np

from . import codec
from .tiles import split

FRAME_COLS = 64
HEADER_BYTES = 2
SLOT_BYTES = 256
WORD_BYTES = 16
PAGE_BYTES = 4096


@dataclass(frozen=True)
class PlaneBases:
    """Byte addresses of one plane's header buffer and data buffer."""

    header: int
    data: int


def check_base(address):
    if address % PAGE_BYTES:
        raise ValueError(f"base {address:#x} is not 4 KiB aligned")


def header_address(bases, row, col):
    return bases.header + (row * FRAME_COLS + col) * HEADER_BYTES


def slot_address(bases, row, col):
    return bases.data + (row * FRAME_COLS + col) * SLOT_BYTES


class DramImage:
    """Sparse byte memory. Bytes never written read as zero and are not
    listed by written()."""

    def __init__(self):
        self.pages = {}
        self.masks = {}

    def write(self, address, data):
        for offset, byte in enumerate(data):
            page, index = divmod(address + offset, PAGE_BYTES)
            if page not in self.pages:
                self.pages[page] = bytearray(PAGE_BYTES)
                self.masks[page] = bytearray(PAGE_BYTES)
            self.pages[page][index] = byte
            self.masks[page][index] = 1

    def read(self, address, length):
        out = bytearray(length)
        for offset in range(length):
            page, index = divmod(address + offset, PAGE_BYTES)
            if page in self.pages:
                out[offset] = self.pages[page][index]
        return bytes(out)

    def written(self):
        """(address, byte) of every written byte in address order."""
        for page in sorted(self.pages):
            data = self.pages[page]
            mask = self.masks[page]
            for index in range(PAGE_BYTES):
                if mask[index]:
                    yield page * PAGE_BYTES + index, data[index]

    def merge(self, other):
        for address, byte in other.written():
            self.write(address, [byte])


def write_record(image, bases, row, col, header, words):
    """Place one tile's header and record sectors in the image."""
    image.write(header_address(bases, row, col), header.to_bytes(HEADER_BYTES, "little"))
    record = b"".join(int(w).to_bytes(WORD_BYTES, "little") for w in words)
    image.write(slot_address(bases, row, col), record)


def read_record(image, bases, row, col):
    """Header and the record words that the header's sector count covers."""
    header = int.from_bytes(image.read(header_address(bases, row, col), HEADER_BYTES), "little")
    words = 2 * ((header >> 2) & 7)
    data = image.read(slot_address(bases, row, col), words * WORD_BYTES)
    return header, [int.from_bytes(data[WORD_BYTES * i : WORD_BYTES * (i + 1)], "little") for i in range(words)]


def write_plane(image, bases, plane_samples, plane, depth, tag, params=None):
    """Encode every tile of a plane (H, W) into the image. Returns the list
    of (row, col, header, mode, sectors)."""
    tile_grid = split(plane_samples)
    if tile_grid.shape[1] > FRAME_COLS:
        raise ValueError("plane is wider than 64 tiles")
    written = []
    for row in range(tile_grid.shape[0]):
        for col in range(tile_grid.shape[1]):
            header, words, mode, sectors = codec.encode_tile(tile_grid[row, col], plane, row, col, tag, depth, params)
            write_record(image, bases, row, col, header, words)
            written.append((row, col, header, mode, sectors))
    return written


def write_frame(image, bases, luma, chroma, depth, tag, params=None):
    """Encode a frame. bases is a pair (luma PlaneBases, chroma PlaneBases)."""
    return [
        write_plane(image, bases[codec.PLANE_LUMA], luma, codec.PLANE_LUMA, depth, tag, params),
        write_plane(image, bases[codec.PLANE_CHROMA], chroma, codec.PLANE_CHROMA, depth, tag, params),
    ]


def expected_reads(image, bases, reads, ref_tag, depth, conceal, params=None):
    """Decoded samples for a list of tile reads (plane, row, col).

    Returns a list of (samples (4, 32), cause) in read order. A faulted tile
    gives the concealment values (Y for luma, Cb and Cr alternating for
    chroma, conceal = (Y, Cb, Cr)) and its cause name."""
    results = []
    for plane, row, col in reads:
        header, words = read_record(image, bases[plane], row, col)
        samples, cause = codec.decode_tile(header, words, plane, row, col, ref_tag, depth, params)
        if cause is not None:
            samples = codec.conceal_tile(plane, conceal)
        results.append((np.asarray(samples, dtype=np.int64), cause))
    return results


def prefix_sectors(record, depth):
    """Sector count that a prefix implies on its own, or None when its
    lengths fit no mode."""
    lengths = codec.prefix_lengths(record)
    if all(length == 0 for length in lengths):
        return 1
    if codec.is_raw_prefix(lengths, depth):
        return codec.raw_sectors(depth)
    if all(codec.TILE_COLS <= length <= codec.TILE_COLS * (codec.UNARY_MAX + depth) for length in lengths):
        sectors = codec.record_sectors(codec.PREFIX_BITS + sum(lengths))
        return sectors if sectors <= codec.max_compressed_sectors(depth) else None
    return None


def logged_cause(image, bases, plane, row, col, ref_tag, depth, params=None):
    """Cause the block logs for one tile read, or None.

    A record whose prefix disagrees with its header is read once more with
    the sector count that its prefix implies. We assume that a CRC pass on
    that read logs CAUSE_HEADER and a failure (or a prefix that fits no
    mode) logs CAUSE_LENGTH. A length fault found by parsing stays
    CAUSE_LENGTH."""
    header, words = read_record(image, bases[plane], row, col)
    samples, cause = codec.decode_tile(header, words, plane, row, col, ref_tag, depth, params)
    if cause != "CAUSE_LENGTH" or samples is not None:
        return cause
    first = int.from_bytes(image.read(slot_address(bases[plane], row, col), WORD_BYTES), "little")
    sectors = prefix_sectors(first, depth)
    if sectors is None:
        return "CAUSE_LENGTH"
    data = image.read(slot_address(bases[plane], row, col), sectors * 2 * WORD_BYTES)
    record = int.from_bytes(data, "little")
    crc = codec.crc_record(record, sectors, codec.crc_seed(plane, row, col, ref_tag))
    return "CAUSE_HEADER" if crc == (record >> codec.CRC_LSB) & 0xFFFF else "CAUSE_LENGTH"
