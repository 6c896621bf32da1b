"""Tile stimulus: random, lavfi and directed tiles for the codec tests."""

from dataclasses import dataclass

import numpy as np

from . import codec
from .frames import LAVFI_SOURCES, lavfi_frames
from .tiles import split

LUMA_ROWS = 512
CHROMA_ROWS = 256
FRAME_COLS = 64


@dataclass
class TileCase:
    """One tile with its position, tag and depth, and a short name."""

    name: str
    plane: int
    row: int
    col: int
    depth: int
    tag: int
    samples: np.ndarray


def random_position(rng, plane):
    rows = LUMA_ROWS if plane == codec.PLANE_LUMA else CHROMA_ROWS
    return int(rng.integers(rows)), int(rng.integers(FRAME_COLS))


def random_tile(rng, depth, style=None):
    """A random tile in one of several styles, from flat to full noise."""
    top = (1 << depth) - 1
    style = style or rng.choice(["noise", "smooth", "texture", "sparse", "edges"])
    y, x = np.mgrid[0:codec.TILE_ROWS, 0:codec.TILE_COLS]
    if style == "noise":
        return rng.integers(0, top + 1, (codec.TILE_ROWS, codec.TILE_COLS))
    if style == "sparse":
        s = np.full((codec.TILE_ROWS, codec.TILE_COLS), rng.integers(0, top + 1))
        count = int(rng.integers(1, 8))
        s[rng.integers(0, codec.TILE_ROWS, count), rng.integers(0, codec.TILE_COLS, count)] = rng.integers(0, top + 1, count)
        return s
    base = rng.uniform(0, top) + rng.uniform(-3, 3) * x * top / 255 + rng.uniform(-8, 8) * y * top / 255
    if style == "edges":
        base = base + (x >= rng.integers(1, 31)) * rng.uniform(-0.5, 0.5) * top
    spread = {"smooth": rng.uniform(0, 3), "texture": rng.uniform(3, 40), "edges": rng.uniform(0, 8)}[style]
    noise = rng.normal(0, spread * top / 255, (codec.TILE_ROWS, codec.TILE_COLS))
    return np.clip(np.rint(base + noise), 0, top).astype(np.int64)


def random_cases(count, seed, depths=(8, 10), planes=(0, 1)):
    rng = np.random.default_rng(seed)
    cases = []
    for i in range(count):
        depth = int(rng.choice(depths))
        plane = int(rng.choice(planes))
        row, col = random_position(rng, plane)
        cases.append(TileCase(f"random{i}", plane, row, col, depth, int(rng.integers(256)), random_tile(rng, depth)))
    return cases


def lavfi_cases(count, seed, depths=(8, 10), planes=(0, 1), width=256, height=64):
    """Tiles cut from lavfi frames of every source, drawn at random."""
    rng = np.random.default_rng(seed)
    pool = []
    for depth in depths:
        for source in LAVFI_SOURCES:
            luma, chroma = lavfi_frames(source, width, height, depth, 1, int(rng.integers(0, 8)), seed)[0]
            for plane in planes:
                grid = split(luma if plane == codec.PLANE_LUMA else chroma)
                for row in range(grid.shape[0]):
                    for col in range(grid.shape[1]):
                        pool.append((f"{source}_{row}_{col}", plane, depth, grid[row, col]))
    cases = []
    for i in rng.choice(len(pool), size=count, replace=count > len(pool)):
        name, plane, depth, samples = pool[i]
        row, col = random_position(rng, plane)
        cases.append(TileCase(name, plane, row, col, depth, int(rng.integers(256)), samples.copy()))
    return cases


# Directed tiles


def constant_cases(rng, depth):
    top = (1 << depth) - 1
    cases = []
    for value in (0, top, 1 << (depth - 1), int(rng.integers(top + 1))):
        s = np.full((codec.TILE_ROWS, codec.TILE_COLS), value)
        cases.append(TileCase(f"constant_luma_{value}", 0, *random_position(rng, 0), depth, int(rng.integers(256)), s))
    for cb, cr in ((0, 0), (top, top), (0, top), (top, 0), (int(rng.integers(top + 1)), int(rng.integers(top + 1)))):
        s = np.empty((codec.TILE_ROWS, codec.TILE_COLS), dtype=np.int64)
        s[:, 0::2] = cb
        s[:, 1::2] = cr
        cases.append(TileCase(f"constant_chroma_{cb}_{cr}", 1, *random_position(rng, 1), depth, int(rng.integers(256)), s))

    # Near-constant tiles that must not give a constant record
    s = np.full((codec.TILE_ROWS, codec.TILE_COLS), top // 3)
    s[3, 31] += 1
    cases.append(TileCase("luma_one_off", 0, *random_position(rng, 0), depth, 0x00, s))
    s = np.full((codec.TILE_ROWS, codec.TILE_COLS), top // 3)
    s[:, 1::2] = top // 2
    cases.append(TileCase("luma_two_values", 0, *random_position(rng, 0), depth, 0xFF, s))
    s = s.copy()
    s[2, 5] = 0
    cases.append(TileCase("chroma_cr_one_off", 1, *random_position(rng, 1), depth, 0xA5, s))
    return cases


def exact_size_tile(rng, plane, depth, target, attempts=20000):
    """Search noise tiles for one whose compressed size is exactly target bits.

    Only the last codeword (row 3, column 31) is adjusted: no other sample
    predicts from it and no pair follows it, so its length alone moves."""
    top = (1 << depth) - 1
    for _ in range(attempts):
        spread = rng.uniform(0.02, 0.2) * top
        base = rng.uniform(0.3, 0.7) * top
        s = np.clip(np.rint(base + rng.normal(0, spread, (codec.TILE_ROWS, codec.TILE_COLS))), 0, top).astype(np.int64)
        m = codec.mapped_residuals(s, plane, depth)
        bits, ks = codec.rice_schedule(m, depth)
        rest = codec.PREFIX_BITS + int(bits.sum()) - int(bits[3, 31])
        k = int(ks[3, 15])
        want = target - rest
        if k + 1 <= want <= k + codec.UNARY_MAX:
            new_m = (want - k - 1) << k
        elif want == codec.UNARY_MAX + depth and (top >> k) >= codec.UNARY_MAX:
            new_m = top
        else:
            continue
        if new_m > top:
            continue
        p = int(codec.predict(s, plane, depth)[3, 31])
        s[3, 31] = (p + int(codec.unzigzag(new_m))) & top
        if codec.is_constant(s, plane):
            continue
        size = int(codec.compressed_size(s, plane, depth))
        assert size == target, (size, target)
        return s
    raise RuntimeError(f"no tile of {target} bits found")


def size_edge_cases(rng, depth):
    cases = []
    raw = codec.RAW_BITS[depth]
    for plane in (0, 1):
        for target, name in ((raw, "at_raw"), (raw - 1, "raw_minus_1")):
            s = exact_size_tile(rng, plane, depth, target)
            cases.append(TileCase(f"size_{name}_p{plane}", plane, *random_position(rng, plane), depth, int(rng.integers(256)), s))
    return cases


def escape_count(samples, plane, depth):
    m = codec.mapped_residuals(samples, plane, depth)
    _, ks = codec.rice_schedule(m, depth)
    q = m >> np.repeat(ks, 2, axis=-1)
    return int((q >= codec.UNARY_MAX).sum())


def escape_cases(rng, depth):
    """Full-scale values in interleaved chroma (and luma for contrast).

    Steps of 0 to full scale wrap to a residual of one, so the escapes come
    from steps of half scale, which give the largest mapped value."""
    top = (1 << depth) - 1
    half = 1 << (depth - 1)
    y, x = np.mgrid[0:codec.TILE_ROWS, 0:codec.TILE_COLS]
    checker = ((x >> 1) + y) % 2 == (x & 1)
    patterns = {
        "full_alternate": (np.where(checker, 0, top), False),
        "full_random": (rng.integers(0, 2, (codec.TILE_ROWS, codec.TILE_COLS)) * top, False),
        "half_alternate": (np.where(checker, 0, half), True),
        "half_cb_step": (np.where((x & 1) == 0, np.where((x >> 1) % 2 == 0, 0, half), top), True),
        "half_rows": (np.where(y % 2 == 0, np.where(x & 1, half, 0), np.where(x & 1, top, half - 1)), True),
        "half_random": (rng.integers(0, 4, (codec.TILE_ROWS, codec.TILE_COLS)) * (half >> 1), True),
    }
    cases = []
    for name, (s, escapes) in patterns.items():
        s = s.astype(np.int64)
        assert not escapes or escape_count(s, 1, depth) > 0, name
        cases.append(TileCase(f"escape_{name}", 1, *random_position(rng, 1), depth, int(rng.integers(256)), s))

    # Escapes inside a record that stays compressed
    for plane in (0, 1):
        s = np.full((codec.TILE_ROWS, codec.TILE_COLS), top // 4, dtype=np.int64)
        s += (x // 4).astype(np.int64)
        for column in (3, 12, 20, 29):
            s[column % 4, column] += half
        assert escape_count(s, plane, depth) > 0
        assert codec.record_summary(s, plane, depth)[0] == codec.MODE_COMPRESSED
        cases.append(TileCase(f"escape_spikes_p{plane}", plane, *random_position(rng, plane), depth, int(rng.integers(256)), s))
    return cases


def quotient_choices(action, k, depth):
    top = (1 << depth) - 1
    qmax = top >> k
    if action == "down":
        options = [(0, 0)]
    elif action == "stay":
        options = [(1, 0), (0, 1), (1, 1), (2, 0), (0, 2)]
    else:
        options = [(3, 0), (2, 1), (1, 2), (0, 3), (4, 4), (15, 0), (0, 15), (15, 15), (16, 0), (0, 16), (16, 16)]
    return [pair for pair in options if max(pair) <= qmax]


def mapped_value(rng, q, k, depth):
    top = (1 << depth) - 1
    if q >= codec.UNARY_MAX:
        return int(rng.integers(codec.UNARY_MAX << k, top + 1))
    low = q << k
    return int(rng.integers(low, min(low + (1 << k), top + 1)))


def walk_row(rng, actions, depth):
    """Mapped values of one row whose pairs follow the given k actions."""
    params = codec.SPEC_PARAMS[depth]
    k = params.k_start
    values = []
    for action in actions:
        options = quotient_choices(action, k, depth)
        if not options:
            options = quotient_choices("stay", k, depth)
        q0, q1 = options[int(rng.integers(len(options)))]
        values += [mapped_value(rng, q0, k, depth), mapped_value(rng, q1, k, depth)]
        k = codec.next_k(k, min(q0, 16) + min(q1, 16), depth, params)
    return values


def k_walk_cases(rng, depth):
    """Rows whose Rice parameter walks 0 to d-1 and back."""
    start = codec.SPEC_PARAMS[depth].k_start
    top_k = depth - 1
    walks = [
        ["down"] * (start + 1) + ["up"] * top_k + ["down"] * 16,
        ["up"] * (top_k - start) + ["stay", "up"] + ["down"] * 16,
    ]
    cases = []
    for plane in (0, 1):
        for variant in range(3):
            rows = [walks[(variant + r) % 2] for r in range(2)]
            rows += [list(rng.choice(["down", "stay", "up"], 16)) for _ in range(2)]
            rows = [(row + ["stay"] * 16)[:16] for row in rows]
            mapped = np.array([walk_row(rng, row, depth) for row in rows])
            s = codec.reconstruct(mapped, plane, depth)
            assert np.array_equal(codec.mapped_residuals(s, plane, depth), mapped)
            cases.append(TileCase(f"k_walk{variant}_p{plane}", plane, *random_position(rng, plane), depth, int(rng.integers(256)), s))
    return cases


def directed_cases(seed=1, depths=(8, 10)):
    """The directed set: constants, extremes, exact raw size, escapes, k
    walks, boundary positions and random tiles on fixed seeds."""
    rng = np.random.default_rng(seed)
    cases = []
    for depth in depths:
        top = (1 << depth) - 1
        cases += constant_cases(rng, depth)
        cases += size_edge_cases(rng, depth)
        cases += escape_cases(rng, depth)
        cases += k_walk_cases(rng, depth)
        corner = random_tile(rng, depth, "texture")
        cases.append(TileCase("corner_luma", 0, LUMA_ROWS - 1, FRAME_COLS - 1, depth, 0xFF, corner))
        cases.append(TileCase("corner_chroma", 1, CHROMA_ROWS - 1, FRAME_COLS - 1, depth, 0xFF, corner))
        cases.append(TileCase("origin_luma", 0, 0, 0, depth, 0x00, random_tile(rng, depth, "smooth")))
        cases.append(TileCase("noise_max", 0, 1, 2, depth, 0x3C, rng.integers(0, top + 1, (4, 32))))
        for i in range(8):
            plane = i % 2
            cases.append(TileCase(f"random_seeded{i}", plane, *random_position(rng, plane), depth, int(rng.integers(256)), random_tile(rng, depth)))
    return cases
