"""Tile codec: prediction, Rice coding, records, CRC and headers of the tile format."""

from dataclasses import dataclass

import numpy as np

TILE_ROWS = 4
TILE_COLS = 32
TILE_SAMPLES = TILE_ROWS * TILE_COLS
PAIRS = TILE_COLS // 2
PREFIX_BITS = 64
LENGTH_BITS = 12
CRC_LSB = 48
SECTOR_BITS = 256
WORD_BITS = 128
WORD_MASK = (1 << WORD_BITS) - 1
UNARY_MAX = 16
RAW_BITS = {8: 1088, 10: 1344}

MODE_INVALID = 0
MODE_COMPRESSED = 1
MODE_RAW = 2
MODE_CONSTANT = 3
MODE_NAMES = {0: "invalid", 1: "compressed", 2: "raw", 3: "constant"}

PLANE_LUMA = 0
PLANE_CHROMA = 1

# fault_cause_e of bdn_pkg
CAUSE_CODES = {
    "CAUSE_NONE": 0,
    "CAUSE_CRC": 1,
    "CAUSE_LENGTH": 2,
    "CAUSE_HEADER": 3,
    "CAUSE_HEADER_TAG": 4,
    "CAUSE_ECC": 5,
    "CAUSE_READ_TIMEOUT": 6,
    "CAUSE_READ_ERROR": 7,
    "CAUSE_HEADER_READ": 8,
    "CAUSE_WRITE_ERROR": 9,
    "CAUSE_WRITE_TIMEOUT": 10,
    "CAUSE_HEADER_WRITE": 11,
    "CAUSE_PARTIAL_WRITE": 12,
}


@dataclass(frozen=True)
class RiceParams:
    """Rice parameter schedule. A pair whose quotient sum is at most
    down_max lowers k, one whose sum is at least up_min raises it."""

    k_start: int
    down_max: int = 0
    up_min: int = 3


SPEC_PARAMS = {8: RiceParams(2, 0, 3), 10: RiceParams(4, 0, 3)}


def check_depth(depth):
    if depth not in (8, 10):
        raise ValueError(f"depth must be 8 or 10, got {depth}")


def distance(plane):
    """Component distance D: 1 for luma, 2 for chroma."""
    return 1 if plane == PLANE_LUMA else 2


def raw_sectors(depth):
    return record_sectors(RAW_BITS[depth])


def record_sectors(bits):
    return (bits + SECTOR_BITS - 1) // SECTOR_BITS


def max_compressed_sectors(depth):
    return 5 if depth == 8 else 6


# Prediction and residuals


def med(a, b, c):
    """Median edge predictor, element-wise."""
    low = np.minimum(a, b)
    high = np.maximum(a, b)
    return np.where(c >= high, low, np.where(c <= low, high, a + b - c))


def predict(samples, plane, depth):
    """Predictions of every sample of one or more tiles (shape (..., 4, 32))."""
    s = np.asarray(samples, dtype=np.int64)
    d = distance(plane)
    p = np.empty_like(s)
    p[..., 0, :d] = 1 << (depth - 1)
    p[..., 0, d:] = s[..., 0, :-d]
    p[..., 1:, :d] = s[..., :-1, :d]
    a = s[..., 1:, :-d]
    b = s[..., :-1, d:]
    c = s[..., :-1, :-d]
    p[..., 1:, d:] = med(a, b, c)
    return p


def zigzag(r):
    r = np.asarray(r, dtype=np.int64)
    return np.where(r >= 0, 2 * r, -2 * r - 1)


def unzigzag(m):
    m = np.asarray(m, dtype=np.int64)
    return np.where(m & 1, -((m + 1) >> 1), m >> 1)


def wrap_residual(difference, depth):
    """Residual modulo 2^d in the signed range."""
    r = np.asarray(difference, dtype=np.int64) & ((1 << depth) - 1)
    return np.where(r >= (1 << (depth - 1)), r - (1 << depth), r)


def mapped_residuals(samples, plane, depth):
    """Zigzag-mapped residuals m of one or more tiles."""
    s = np.asarray(samples, dtype=np.int64)
    return zigzag(wrap_residual(s - predict(s, plane, depth), depth))


def reconstruct(mapped, plane, depth):
    """Samples of one tile from its mapped residuals, in decode order."""
    m = np.asarray(mapped, dtype=np.int64).reshape(TILE_ROWS, TILE_COLS)
    mask = (1 << depth) - 1
    d = distance(plane)
    s = np.zeros((TILE_ROWS, TILE_COLS), dtype=np.int64)
    for y in range(TILE_ROWS):
        for x in range(TILE_COLS):
            if y == 0 and x < d:
                p = 1 << (depth - 1)
            elif y == 0:
                p = s[0, x - d]
            elif x < d:
                p = s[y - 1, x]
            else:
                p = int(med(s[y, x - d], s[y - 1, x], s[y - 1, x - d]))
            s[y, x] = (p + int(unzigzag(m[y, x] & mask))) & mask
    return s


# Rice coding


def next_k(k, quotient_sum, depth, params):
    if quotient_sum <= params.down_max:
        return max(k - 1, 0)
    if quotient_sum >= params.up_min:
        return min(k + 1, depth - 1)
    return k


def rice_schedule(mapped, depth, params=None):
    """Vectorized Rice pass over one or more tiles of mapped values.

    Returns (bits, k) where bits has the shape of mapped (codeword lengths)
    and k has shape (..., 4, 16) (the parameter of each pair)."""
    params = params or SPEC_PARAMS[depth]
    m = np.asarray(mapped, dtype=np.int64)
    pairs = m.reshape(m.shape[:-1] + (PAIRS, 2))
    k = np.full(m.shape[:-1], params.k_start, dtype=np.int64)
    bits = np.empty_like(pairs)
    ks = np.empty(m.shape[:-1] + (PAIRS,), dtype=np.int64)
    for i in range(PAIRS):
        ks[..., i] = k
        q = pairs[..., i, :] >> k[..., None]
        escape = q >= UNARY_MAX
        bits[..., i, :] = np.where(escape, UNARY_MAX + depth, q + 1 + k[..., None])
        total = np.minimum(q, UNARY_MAX).sum(axis=-1)
        k = np.where(
            total <= params.down_max,
            np.maximum(k - 1, 0),
            np.where(total >= params.up_min, np.minimum(k + 1, depth - 1), k),
        )
    return bits.reshape(m.shape), ks


def is_constant(samples, plane):
    """True per tile when every sample of each component is equal."""
    s = np.asarray(samples)
    if plane == PLANE_LUMA:
        flat = s.reshape(s.shape[:-2] + (-1,))
        return np.all(flat == flat[..., :1], axis=-1)
    cb = s[..., :, 0::2].reshape(s.shape[:-2] + (-1,))
    cr = s[..., :, 1::2].reshape(s.shape[:-2] + (-1,))
    return np.all(cb == cb[..., :1], axis=-1) & np.all(cr == cr[..., :1], axis=-1)


def substream_lengths(samples, plane, depth, params=None):
    """Compressed substream lengths in bits, shape (..., 4)."""
    bits, _ = rice_schedule(mapped_residuals(samples, plane, depth), depth, params)
    return bits.sum(axis=-1)


def compressed_size(samples, plane, depth, params=None):
    """Size in bits of the compressed record, whatever mode is chosen."""
    return PREFIX_BITS + substream_lengths(samples, plane, depth, params).sum(axis=-1)


def record_summary(samples, plane, depth, params=None):
    """Vectorized mode, record bits and sector count of one or more tiles."""
    s = np.asarray(samples, dtype=np.int64)
    return summary_from_mapped(mapped_residuals(s, plane, depth), is_constant(s, plane), depth, params)


def summary_from_mapped(mapped, constant, depth, params=None):
    """record_summary from precomputed mapped residuals and constant flags."""
    bits, _ = rice_schedule(mapped, depth, params)
    size = PREFIX_BITS + bits.sum(axis=(-2, -1))
    raw = RAW_BITS[depth]
    mode = np.where(constant, MODE_CONSTANT, np.where(size < raw, MODE_COMPRESSED, MODE_RAW))
    record_bits = np.where(constant, PREFIX_BITS + 2 * depth, np.where(size < raw, size, raw))
    return mode, record_bits, (record_bits + SECTOR_BITS - 1) // SECTOR_BITS


class BitWriter:
    """Record bits in stream order, bit 0 first, held in one integer."""

    def __init__(self, position=0):
        self.value = 0
        self.position = position

    def put(self, value, width):
        if width:
            self.value |= (value & ((1 << width) - 1)) << self.position
            self.position += width


def unary(q):
    """Unary part as (value, width) with the first bit in bit 0."""
    if q >= UNARY_MAX:
        return (1 << UNARY_MAX) - 1, UNARY_MAX
    return (1 << q) - 1, q + 1


def remainder(m, q, k, depth):
    if q >= UNARY_MAX:
        return m, depth
    return m & ((1 << k) - 1), k


def encode_substream(writer, row_mapped, depth, params):
    """Append one row's 16 pairs to writer and return the row length in bits."""
    start = writer.position
    k = params.k_start
    for i in range(PAIRS):
        m0 = int(row_mapped[2 * i])
        m1 = int(row_mapped[2 * i + 1])
        q0 = m0 >> k
        q1 = m1 >> k
        writer.put(*unary(q0))
        writer.put(*unary(q1))
        writer.put(*remainder(m0, q0, k, depth))
        writer.put(*remainder(m1, q1, k, depth))
        k = next_k(k, min(q0, UNARY_MAX) + min(q1, UNARY_MAX), depth, params)
    return writer.position - start


# CRC


def crc_seed(plane, row, col, tag):
    position = ((plane & 1) << 15) | ((row & 0x1FF) << 6) | (col & 0x3F)
    return 0xFFFF ^ position ^ ((tag & 0xFF) << 8)


def crc_bits(bits, seed=0xFFFF):
    """Bit engine of the tile format: MSB-first register, bits in the given order."""
    c = seed
    for b in bits:
        if ((c >> 15) ^ b) & 1:
            c = ((c << 1) ^ 0x1021) & 0xFFFF
        else:
            c = (c << 1) & 0xFFFF
    return c


def _make_table():
    table = []
    for byte in range(256):
        c = byte << 8
        for _ in range(8):
            c = ((c << 1) ^ 0x1021) if c & 0x8000 else (c << 1)
            c &= 0xFFFF
        table.append(c)
    return table


CRC_TABLE = _make_table()
_REVERSED = [int(f"{b:08b}"[::-1], 2) for b in range(256)]


def crc_bytes_msb_first(data, seed=0xFFFF):
    """Byte-wise table CRC, each byte fed most significant bit first
    (CRC-16/CCITT-FALSE with seed 0xFFFF)."""
    c = seed
    for byte in data:
        c = ((c << 8) & 0xFFFF) ^ CRC_TABLE[((c >> 8) ^ byte) & 0xFF]
    return c


def crc_record(record, sectors, seed):
    """CRC of a record held as an integer, over whole sectors in record bit
    order (bit 0 of byte 0 first), with the CRC field taken as zero."""
    value = record & ~(0xFFFF << CRC_LSB)
    data = value.to_bytes(sectors * SECTOR_BITS // 8, "little")
    # Record bit order is LSB first within a byte, so reverse each byte.
    return crc_bytes_msb_first((_REVERSED[b] for b in data), seed)


# Header


def make_header(mode, sectors, tag):
    h = (mode & 3) | ((sectors & 7) << 2) | ((tag & 0xFF) << 5)
    parity = bin(h).count("1") & 1
    return h | (parity << 15)


def parse_header(header):
    return {
        "mode": header & 3,
        "sectors": (header >> 2) & 7,
        "tag": (header >> 5) & 0xFF,
        "reserved": (header >> 13) & 3,
        "parity": (header >> 15) & 1,
    }


def check_header(header, ref_tag, depth):
    """Header check for a reference read: a cause name, or None when valid.

    Order: parity and reserved bits, then mode invalid, then the frame tag,
    then mode against sector count."""
    h = parse_header(header)
    if bin(header & 0xFFFF).count("1") & 1 or h["reserved"]:
        return "CAUSE_HEADER"
    if h["mode"] == MODE_INVALID:
        return "CAUSE_HEADER"
    if h["tag"] != (ref_tag & 0xFF):
        return "CAUSE_HEADER_TAG"
    sectors = h["sectors"]
    if h["mode"] == MODE_COMPRESSED:
        ok = 1 <= sectors <= max_compressed_sectors(depth)
    elif h["mode"] == MODE_RAW:
        ok = sectors == raw_sectors(depth)
    else:
        ok = sectors == 1
    return None if ok else "CAUSE_HEADER"


# Records


def words_to_int(words):
    value = 0
    for i, w in enumerate(words):
        value |= (int(w) & WORD_MASK) << (WORD_BITS * i)
    return value


def int_to_words(value, count):
    return [(value >> (WORD_BITS * i)) & WORD_MASK for i in range(count)]


def prefix_lengths(record):
    return [(record >> (LENGTH_BITS * r)) & 0xFFF for r in range(TILE_ROWS)]


def is_raw_prefix(lengths, depth):
    return all(length == TILE_COLS * depth for length in lengths)


def _check_samples(samples, depth):
    s = np.asarray(samples, dtype=np.int64).reshape(TILE_ROWS, TILE_COLS)
    if s.min() < 0 or s.max() >= (1 << depth):
        raise ValueError(f"sample out of range for depth {depth}")
    return s


def build_record(samples, plane, depth, params=None):
    """Record of one tile before the CRC: (record int, mode, sectors, lengths)."""
    check_depth(depth)
    params = params or SPEC_PARAMS[depth]
    s = _check_samples(samples, depth)

    # Constant record
    if is_constant(s, plane):
        second = s[0, 1] if plane == PLANE_CHROMA else s[0, 0]
        record = (int(s[0, 0]) << PREFIX_BITS) | (int(second) << (PREFIX_BITS + depth))
        return record, MODE_CONSTANT, 1, [0] * TILE_ROWS

    # Compressed record
    m = mapped_residuals(s, plane, depth)
    writer = BitWriter(PREFIX_BITS)
    lengths = [encode_substream(writer, m[y], depth, params) for y in range(TILE_ROWS)]
    size = writer.position
    if size < RAW_BITS[depth]:
        record = writer.value
        mode = MODE_COMPRESSED
        sectors = record_sectors(size)
    else:
        writer = BitWriter(PREFIX_BITS)
        for value in s.reshape(-1):
            writer.put(int(value), depth)
        record = writer.value
        mode = MODE_RAW
        sectors = raw_sectors(depth)
        lengths = [TILE_COLS * depth] * TILE_ROWS

    for y, length in enumerate(lengths):
        record |= length << (LENGTH_BITS * y)
    return record, mode, sectors, lengths


def encode_tile(samples, plane, row, col, tag, depth, params=None):
    """Encode one tile (samples[4][32]).

    Returns (header, words, mode, sectors): the 16-bit header, the record as
    2 * sectors 128-bit integers (word 0 first), the mode code and the
    sector count."""
    record, mode, sectors, _ = build_record(samples, plane, depth, params)
    crc = crc_record(record, sectors, crc_seed(plane, row, col, tag))
    record |= crc << CRC_LSB
    return make_header(mode, sectors, tag), int_to_words(record, 2 * sectors), mode, sectors


class BitReader:
    """Reads a record integer from a bit position; bits past limit read zero."""

    def __init__(self, record, position, limit):
        self.record = record
        self.position = position
        self.limit = limit

    def bit(self):
        b = (self.record >> self.position) & 1 if self.position < self.limit else 0
        self.position += 1
        return b

    def take(self, width):
        value = 0
        for i in range(width):
            value |= self.bit() << i
        return value

    def unary(self):
        q = 0
        while q < UNARY_MAX:
            if not self.bit():
                return q
            q += 1
        return q


def decode_substream(reader, depth, params):
    """Parse 32 codewords, returning mapped values masked to d bits."""
    mask = (1 << depth) - 1
    k = params.k_start
    values = []
    for _ in range(PAIRS):
        q0 = reader.unary()
        q1 = reader.unary()
        pair = []
        for q in (q0, q1):
            if q >= UNARY_MAX:
                pair.append(reader.take(depth))
            else:
                pair.append(((q << k) | reader.take(k)) & mask)
        values.extend(pair)
        k = next_k(k, q0 + q1, depth, params)
    return values


def decode_tile(header, words, plane, row, col, ref_tag, depth, params=None, header_checks=True):
    """Decode one tile read with the record checks of the tile format.

    words are the loaded record words (only the first 2 * header sectors
    are used, missing words read as zero). Returns (samples, cause): samples
    is a (4, 32) int array, or None when the record could not be parsed, and
    cause is None or a fault_cause_e name. A length fault found after
    parsing returns the parsed samples together with CAUSE_LENGTH. With
    header_checks false the header is taken as it is, as a decompressor
    takes it, and only the record checks apply."""
    check_depth(depth)
    params = params or SPEC_PARAMS[depth]

    # Header
    cause = check_header(header, ref_tag, depth) if header_checks else None
    if cause:
        return None, cause
    h = parse_header(header)
    mode = h["mode"]
    loaded = list(words)[: 2 * h["sectors"]]
    limit = WORD_BITS * len(loaded)
    record = words_to_int(loaded)

    # Prefix against header
    lengths = prefix_lengths(record)
    if mode == MODE_CONSTANT:
        ok = all(length == 0 for length in lengths)
        implied = 1
    elif mode == MODE_RAW:
        ok = is_raw_prefix(lengths, depth)
        implied = raw_sectors(depth)
    else:
        # Four lengths of 32 * d are a raw prefix, never a compressed one,
        # because a compressed record is always smaller than the raw size
        ok = all(TILE_COLS <= length <= TILE_COLS * (UNARY_MAX + depth) for length in lengths)
        ok &= not is_raw_prefix(lengths, depth)
        implied = record_sectors(PREFIX_BITS + sum(lengths))
    if not ok or implied != h["sectors"]:
        return None, "CAUSE_LENGTH"

    # CRC
    crc = crc_record(record, implied, crc_seed(plane, row, col, ref_tag))
    if crc != (record >> CRC_LSB) & 0xFFFF:
        return None, "CAUSE_CRC"

    # Parse
    mask = (1 << depth) - 1
    if mode == MODE_CONSTANT:
        first = (record >> PREFIX_BITS) & mask
        second = (record >> (PREFIX_BITS + depth)) & mask
        s = np.full((TILE_ROWS, TILE_COLS), first, dtype=np.int64)
        if plane == PLANE_CHROMA:
            s[:, 1::2] = second
        return s, None
    if mode == MODE_RAW:
        reader = BitReader(record, PREFIX_BITS, limit)
        s = np.array([reader.take(depth) for _ in range(TILE_SAMPLES)], dtype=np.int64)
        return s.reshape(TILE_ROWS, TILE_COLS), None
    start = PREFIX_BITS
    mapped = []
    consumed_ok = True
    for length in lengths:
        reader = BitReader(record, start, limit)
        mapped.append(decode_substream(reader, depth, params))
        consumed_ok &= reader.position - start == length
        start += length
    s = reconstruct(np.array(mapped), plane, depth)
    return s, (None if consumed_ok else "CAUSE_LENGTH")


def conceal_tile(plane, conceal):
    """Concealment samples: conceal = (Y, Cb, Cr)."""
    s = np.full((TILE_ROWS, TILE_COLS), conceal[0], dtype=np.int64)
    if plane == PLANE_CHROMA:
        s[:, 0::2] = conceal[1]
        s[:, 1::2] = conceal[2]
    return s
