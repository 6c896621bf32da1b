"""Directed corruptions of a reference image and the fault each one must log."""

from itertools import combinations

from . import codec, dram

HEADER_BITS = 16
MODE_SECTOR_BITS = (0, 1, 2, 3, 4)
PARITY_BIT = 15
RESERVED_BIT = 13
TAG_LSB = 5


def read_header(image, bases, row, col):
    return int.from_bytes(image.read(dram.header_address(bases, row, col), dram.HEADER_BYTES), "little")


def write_header(image, bases, row, col, header):
    image.write(dram.header_address(bases, row, col), header.to_bytes(dram.HEADER_BYTES, "little"))


def flip_record_bits(image, bases, row, col, bits):
    slot = dram.slot_address(bases, row, col)
    for bit in bits:
        value = image.read(slot + bit // 8, 1)[0] ^ (1 << (bit % 8))
        image.write(slot + bit // 8, [value])


def tile_state(image, bases, plane, row, col, tag, depth):
    """Decode result and logged cause of one tile as the image stands."""
    header, words = dram.read_record(image, bases[plane], row, col)
    samples, cause = codec.decode_tile(header, words, plane, row, col, tag, depth)
    logged = dram.logged_cause(image, bases, plane, row, col, tag, depth)
    return samples, cause, logged


def try_header(image, bases, plane, row, col, tag, depth, header, check_cause, logged_cause):
    """Place header when its check and logged causes are the ones asked for.
    The image is left unchanged otherwise."""
    old = read_header(image, bases[plane], row, col)
    write_header(image, bases[plane], row, col, header)
    _, cause, logged = tile_state(image, bases, plane, row, col, tag, depth)
    if cause == check_cause and logged == logged_cause:
        return True
    write_header(image, bases[plane], row, col, old)
    return False


def apply(image, bases, entry, tag, depth):
    """Apply one corruption [kind, plane, row, col, ...] and return the cause
    name that the block must log for the tile. Raises ValueError when the
    tile's record does not allow the corruption."""
    kind, plane, row, col = entry[:4]
    header = read_header(image, bases[plane], row, col)
    _, words = dram.read_record(image, bases[plane], row, col)
    sectors = (header >> 2) & 7

    if kind == "crc":
        # A data bit of the last sector, so the prefix still agrees
        flip_record_bits(image, bases[plane], row, col, [codec.PREFIX_BITS + 3 if sectors == 1 else 256 * (sectors - 1) + 7])
        expected = ("CAUSE_CRC", "CAUSE_CRC")
    elif kind == "length":
        # Prefix length bits that change the implied sector count, so the
        # verify read covers other sectors and its CRC fails. A constant
        # record has no such bits and gets a prefix that fits no mode.
        legal = entry[4:] != ["illegal"]
        for attempt in ((legal, not legal) if legal else (False,)):
            for low, high in combinations(range(4 * codec.LENGTH_BITS), 2):
                flip_record_bits(image, bases[plane], row, col, [low, high])
                _, cause, logged = tile_state(image, bases, plane, row, col, tag, depth)
                first = int.from_bytes(image.read(dram.slot_address(bases[plane], row, col), 16), "little")
                if cause == logged == "CAUSE_LENGTH" and (dram.prefix_sectors(first, depth) is not None) == attempt:
                    return "CAUSE_LENGTH"
                flip_record_bits(image, bases[plane], row, col, [low, high])
        raise ValueError(f"no length corruption for tile {plane}/{row}/{col}")
    elif kind == "header_swap":
        # Two flipped bits that keep the parity and a legal header, one of
        # them in the named field, so only the verify read can tell
        field = {"mode": (0, 1), "sectors": (2, 3, 4)}[entry[4]]
        for pair in combinations(MODE_SECTOR_BITS + (PARITY_BIT,), 2):
            if not set(pair) & set(field):
                continue
            changed = header ^ (1 << pair[0]) ^ (1 << pair[1])
            if try_header(image, bases, plane, row, col, tag, depth, changed, "CAUSE_LENGTH", "CAUSE_HEADER"):
                return "CAUSE_HEADER"
        raise ValueError(f"no parity-keeping {entry[4]} flip for tile {plane}/{row}/{col}")
    elif kind == "raw_mode":
        # Both mode bits of a raw record's header, so it reads as compressed
        # with the raw sector count and the parity kept
        if header & 3 != codec.MODE_RAW:
            raise ValueError(f"tile {plane}/{row}/{col} is not stored raw")
        if not try_header(image, bases, plane, row, col, tag, depth, header ^ 3, "CAUSE_LENGTH", "CAUSE_HEADER"):
            raise ValueError(f"raw mode flip of tile {plane}/{row}/{col} is not a header fault")
        return "CAUSE_HEADER"
    elif kind == "header_parity":
        write_header(image, bases[plane], row, col, header ^ (1 << PARITY_BIT))
        expected = ("CAUSE_HEADER", "CAUSE_HEADER")
    elif kind == "header_reserved":
        write_header(image, bases[plane], row, col, header ^ (1 << RESERVED_BIT) ^ (1 << PARITY_BIT))
        expected = ("CAUSE_HEADER", "CAUSE_HEADER")
    elif kind == "header_tag":
        write_header(image, bases[plane], row, col, header ^ (1 << TAG_LSB) ^ (1 << PARITY_BIT))
        expected = ("CAUSE_HEADER_TAG", "CAUSE_HEADER_TAG")
    elif kind == "header_invalid":
        write_header(image, bases[plane], row, col, codec.make_header(codec.MODE_INVALID, sectors, tag))
        expected = ("CAUSE_HEADER", "CAUSE_HEADER")
    elif kind == "header_mismatch":
        # Mode and sector count that disagree, with even parity
        mode = header & 3
        wrong = {codec.MODE_COMPRESSED: 7, codec.MODE_RAW: 3, codec.MODE_CONSTANT: 2}[mode]
        write_header(image, bases[plane], row, col, codec.make_header(mode, wrong, tag))
        expected = ("CAUSE_HEADER", "CAUSE_HEADER")
    else:
        raise ValueError(f"unknown corruption {kind}")
    _, cause, logged = tile_state(image, bases, plane, row, col, tag, depth)
    if (cause, logged) != expected:
        raise ValueError(f"{kind} on tile {plane}/{row}/{col} gives {cause}/{logged}, {expected} intended")
    return logged
