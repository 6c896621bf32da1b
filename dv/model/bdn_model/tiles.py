"""Planes to tiles and back."""

import numpy as np

from .codec import TILE_COLS, TILE_ROWS


def plane_shape_ok(plane):
    rows, cols = plane.shape
    return rows % TILE_ROWS == 0 and cols % TILE_COLS == 0


def split(plane):
    """Split a plane (H, W) into tiles of shape (H/4, W/32, 4, 32).

    A chroma plane is given as interleaved CbCr samples (H/2 lines of W
    samples), so even tile columns are Cb."""
    plane = np.asarray(plane, dtype=np.int64)
    if not plane_shape_ok(plane):
        raise ValueError(f"plane {plane.shape} is not a whole number of tiles")
    rows, cols = plane.shape
    tiles = plane.reshape(rows // TILE_ROWS, TILE_ROWS, cols // TILE_COLS, TILE_COLS)
    return tiles.transpose(0, 2, 1, 3).copy()


def join(tiles):
    """Inverse of split."""
    tiles = np.asarray(tiles)
    tile_rows, tile_cols = tiles.shape[:2]
    return tiles.transpose(0, 2, 1, 3).reshape(tile_rows * TILE_ROWS, tile_cols * TILE_COLS)
