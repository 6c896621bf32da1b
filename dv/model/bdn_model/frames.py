"""Test frames from ffmpeg lavfi sources, with a NumPy generator for synthetic content."""

import shutil
import subprocess

import numpy as np

# The gradients source differs from run to run even with a fixed seed, so it
# is left out of the sources that tests draw from.
LAVFI_SOURCES = ("testsrc2", "mandelbrot", "smptebars", "zoneplate")
# testsrc2 under strong uniform noise, so that nearly every 8-bit tile is
# stored raw (5 sectors). The noise filter is seeded, so frames repeat.
NOISY_SOURCE = "testsrc2_noise"
MAX_WIDTH = 2048


def check_size(width, height):
    if width % 32 or width <= 0 or width > MAX_WIDTH:
        raise ValueError(f"width {width} must be a multiple of 32 up to {MAX_WIDTH}")
    if height % 8 or height <= 0:
        raise ValueError(f"height {height} must be a multiple of 8")


def parse_nv12(data, width, height):
    """Luma (H, W) and interleaved chroma (H/2, W) of one NV12 frame."""
    y = np.frombuffer(data, dtype=np.uint8, count=width * height)
    uv = np.frombuffer(data, dtype=np.uint8, count=width * height // 2, offset=width * height)
    return y.reshape(height, width).astype(np.int64), uv.reshape(height // 2, width).astype(np.int64)


def parse_p010(data, width, height):
    """Luma and chroma of one P010LE frame, each value the container >> 6."""
    words = np.frombuffer(data, dtype="<u2", count=width * height * 3 // 2).astype(np.int64) >> 6
    y = words[: width * height].reshape(height, width)
    uv = words[width * height :].reshape(height // 2, width)
    return y, uv


def frame_bytes(width, height, depth):
    return width * height * 3 // 2 * (1 if depth == 8 else 2)


def lavfi_frames(source, width, height, depth, count=1, start=0, seed=0):
    """Frames from an ffmpeg lavfi source as a list of (luma, chroma).

    source is a lavfi source name (testsrc2, mandelbrot, smptebars,
    gradients, zoneplate, ...). Frames start..start+count-1 are returned.
    Raises RuntimeError when ffmpeg is missing or fails."""
    check_size(width, height)
    ffmpeg = shutil.which("ffmpeg")
    if ffmpeg is None:
        raise RuntimeError("ffmpeg not found on PATH, lavfi test frames cannot be made")
    options = f"size={width}x{height}:rate=25"
    if source == "gradients":
        options += f":seed={seed}"
    elif source == "zoneplate":
        options += ":kx2=64:ky2=64:kt=8"
    graph = f"{source}={options}"
    if source == NOISY_SOURCE:
        graph = f"testsrc2={options},noise=alls=80:allf=u:all_seed={seed + 1}"
    pix_fmt = "nv12" if depth == 8 else "p010le"
    command = [
        ffmpeg, "-v", "error", "-nostdin",
        "-f", "lavfi", "-i", graph,
        "-frames:v", str(start + count),
        "-pix_fmt", pix_fmt, "-f", "rawvideo", "-",
    ]
    result = subprocess.run(command, capture_output=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"ffmpeg failed: {result.stderr.decode(errors='replace').strip()}")
    size = frame_bytes(width, height, depth)
    if len(result.stdout) != size * (start + count):
        raise RuntimeError(f"ffmpeg returned {len(result.stdout)} bytes, expected {size * (start + count)}")
    parse = parse_nv12 if depth == 8 else parse_p010
    return [parse(result.stdout[size * i : size * (i + 1)], width, height) for i in range(start, start + count)]


def synthetic_frame(width, height, depth, seed=0):
    """Pure NumPy frame (gradients, edges, texture and noise). Used only when
    a test asks for synthetic content, never as a stand-in for ffmpeg."""
    check_size(width, height)
    rng = np.random.default_rng(seed)
    top = (1 << depth) - 1

    def plane(rows, cols):
        y, x = np.mgrid[0:rows, 0:cols].astype(np.float64)
        gradient = (x / cols * rng.uniform(0.2, 0.8) + y / rows * rng.uniform(0.1, 0.4)) * top
        waves = 0.1 * top * np.sin(x / rng.uniform(3, 40)) * np.cos(y / rng.uniform(3, 40))
        blocks = ((x // rng.integers(16, 97) + y // rng.integers(8, 49)) % 2) * rng.uniform(0, 0.2) * top
        noise = rng.normal(0, rng.uniform(0.5, 6.0) * top / 255, (rows, cols))
        values = np.rint(gradient + waves + blocks + noise)
        return np.clip(values, 0, top).astype(np.int64)

    return plane(height, width), plane(height // 2, width)


def make_frames(source, width, height, depth, count=1, start=0, seed=0):
    """Frames from a lavfi source, or from the NumPy generator when source
    is 'synthetic'."""
    if source == "synthetic":
        return [synthetic_frame(width, height, depth, seed + i) for i in range(start, start + count)]
    return lavfi_frames(source, width, height, depth, count, start, seed)
