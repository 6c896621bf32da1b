"""Unit-test vector files of the compressor and decompressor testbenches.

One record per tile, fields separated by single spaces, lowercase hex:

    T <plane> <row> <col> <depth10> <tag hex2>
    S <128 samples, 3 hex digits each, row 0 first>
    H <header hex4> <mode> <sectors>
    W <word hex32>        (2 * sectors lines, word 0 first)

and a final line E."""

from dataclasses import dataclass

import numpy as np

from . import codec


@dataclass
class Vector:
    plane: int
    row: int
    col: int
    depth: int
    tag: int
    samples: np.ndarray
    header: int
    mode: int
    sectors: int
    words: list


def encode_case(case, params=None):
    header, words, mode, sectors = codec.encode_tile(case.samples, case.plane, case.row, case.col, case.tag, case.depth, params)
    return Vector(case.plane, case.row, case.col, case.depth, case.tag, np.asarray(case.samples), header, mode, sectors, words)


def format_vector(v):
    lines = [
        f"T {v.plane} {v.row} {v.col} {1 if v.depth == 10 else 0} {v.tag:02x}",
        "S " + " ".join(f"{int(x):03x}" for x in np.asarray(v.samples).reshape(-1)),
        f"H {v.header:04x} {v.mode} {v.sectors}",
    ]
    lines += [f"W {w:032x}" for w in v.words]
    return "\n".join(lines) + "\n"


def write_vectors(path, vectors):
    with open(path, "w") as out:
        for v in vectors:
            out.write(format_vector(v))
        out.write("E\n")


def read_vectors(path):
    """Parse a vector file, checking its layout. Returns a list of Vector."""
    vectors = []
    ended = False
    with open(path) as source:
        lines = [line.rstrip("\n") for line in source]
    i = 0
    while i < len(lines):
        fields = lines[i].split(" ")
        if fields[0] == "E":
            ended = i == len(lines) - 1
            break
        if fields[0] != "T" or len(fields) != 6:
            raise ValueError(f"line {i + 1}: expected T record")
        plane, row, col, depth10 = (int(x) for x in fields[1:5])
        tag = int(fields[5], 16)
        samples_line = lines[i + 1].split(" ")
        if samples_line[0] != "S" or len(samples_line) != 1 + codec.TILE_SAMPLES:
            raise ValueError(f"line {i + 2}: expected S record")
        samples = np.array([int(x, 16) for x in samples_line[1:]], dtype=np.int64).reshape(codec.TILE_ROWS, codec.TILE_COLS)
        header_line = lines[i + 2].split(" ")
        if header_line[0] != "H" or len(header_line) != 4:
            raise ValueError(f"line {i + 3}: expected H record")
        header = int(header_line[1], 16)
        mode, sectors = int(header_line[2]), int(header_line[3])
        words = []
        for j in range(2 * sectors):
            word_line = lines[i + 3 + j].split(" ")
            if word_line[0] != "W" or len(word_line) != 2 or len(word_line[1]) != 32:
                raise ValueError(f"line {i + 4 + j}: expected W record")
            words.append(int(word_line[1], 16))
        vectors.append(Vector(plane, row, col, 10 if depth10 else 8, tag, samples, header, mode, sectors, words))
        i += 3 + 2 * sectors
    if not ended:
        raise ValueError("missing final E line")
    return vectors
