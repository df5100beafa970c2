#!/usr/bin/env python3
"""Accuracy content: a textured reference, a source displaced per 16x16 block by known
quarter-sample MVs through the HEVC luma filter, Gaussian noise and impulse pixels."""

import argparse
import os

import numpy as np

# HEVC luma interpolation taps for fractions 0 to 3
TAPS = np.array(
    [
        [0, 0, 0, 64, 0, 0, 0, 0],
        [-1, 4, -10, 58, 17, -5, 1, 0],
        [-1, 4, -11, 40, 40, -11, 4, -1],
        [0, 1, -5, 17, 58, -10, 4, -1],
    ],
    dtype=np.int64,
)


def texture(rng, width, height, top, contrast):
    """Band-limited noise at three scales, at a fixed standard deviation around mid-range."""
    picture = np.zeros((height, width))
    for cell, weight in ((32, 1.0), (8, 0.7), (2, 0.35)):
        grid = rng.standard_normal((height // cell + 3, width // cell + 3))
        ys = np.arange(height) / cell
        xs = np.arange(width) / cell
        y0 = ys.astype(int)
        x0 = xs.astype(int)
        fy = (ys - y0)[:, None]
        fx = (xs - x0)[None, :]
        top_row = grid[y0][:, x0] * (1 - fx) + grid[y0][:, x0 + 1] * fx
        bottom_row = grid[y0 + 1][:, x0] * (1 - fx) + grid[y0 + 1][:, x0 + 1] * fx
        picture += weight * (top_row * (1 - fy) + bottom_row * fy)
    # Scale by the standard deviation rather than the extremes, because one outlying sample
    # would otherwise set the contrast and with it the difficulty of the whole picture
    picture -= picture.mean()
    picture *= contrast * (top + 1) / 256 / picture.std()
    picture += (top + 1) / 2
    return np.clip(np.rint(picture), 0, top).astype(np.int64)


def filter_rows(window, frac, size):
    return sum(TAPS[frac][k] * window[:, k : k + size] for k in range(8))


def filter_cols(window, frac, size):
    return sum(TAPS[frac][k] * window[k : k + size, :] for k in range(8))


def predict_block(reference, x0, y0, size, mv_x, mv_y, bit_depth):
    """HEVC uni-prediction of one block at a quarter-sample MV, edges replicated."""
    height, width = reference.shape
    int_x, frac_x = mv_x >> 2, mv_x & 3
    int_y, frac_y = mv_y >> 2, mv_y & 3
    rows = np.clip(np.arange(y0 + int_y - 3, y0 + int_y + size + 4), 0, height - 1)
    cols = np.clip(np.arange(x0 + int_x - 3, x0 + int_x + size + 4), 0, width - 1)
    window = reference[np.ix_(rows, cols)]
    shift1 = min(4, bit_depth - 8)
    shift3 = max(2, 14 - bit_depth)
    if frac_x == 0 and frac_y == 0:
        prediction = window[3 : 3 + size, 3 : 3 + size] << shift3
    elif frac_y == 0:
        prediction = filter_rows(window[3 : 3 + size], frac_x, size) >> shift1
    elif frac_x == 0:
        prediction = filter_cols(window[:, 3 : 3 + size], frac_y, size) >> shift1
    else:
        prediction = filter_cols(filter_rows(window, frac_x, size) >> shift1, frac_y, size) >> 6

    # Default weighted prediction of one list
    shift = 14 - bit_depth
    return np.clip((prediction + (1 << (shift - 1))) >> shift, 0, (1 << bit_depth) - 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--width", type=int, default=256)
    parser.add_argument("--height", type=int, default=128)
    parser.add_argument("--bits", type=int, choices=(8, 10), default=8)
    parser.add_argument("--range", type=int, default=48, help="largest |MV| in samples")
    parser.add_argument(
        "--contrast", type=float, default=32.0, help="texture deviation in 8-bit codes"
    )
    parser.add_argument("--sigma", type=float, default=6.0)
    parser.add_argument("--impulse", type=float, default=0.01)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="prefix of the _ref.y, _src.y and _mv.txt files")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    top = (1 << args.bits) - 1
    scale = 1 << (args.bits - 8)
    reference = texture(rng, args.width, args.height, top, args.contrast)
    source = np.zeros_like(reference)
    lines = []
    # Each block's reference, filter taps included, stays inside the picture, because motion
    # into the padding ties with every other MV that lands there
    limit = 4 * args.range
    for by in range((args.height + 15) // 16):
        for bx in range((args.width + 15) // 16):
            low_x = max(-limit, 4 * (3 - 16 * bx))
            high_x = min(limit, 4 * (args.width - 16 * bx - 16 - 5))
            low_y = max(-limit, 4 * (3 - 16 * by))
            high_y = min(limit, 4 * (args.height - 16 * by - 16 - 5))
            mv_x = int(rng.integers(low_x, high_x + 1))
            mv_y = int(rng.integers(low_y, high_y + 1))
            block = predict_block(reference, 16 * bx, 16 * by, 16, mv_x, mv_y, args.bits)
            h = min(16, args.height - 16 * by)
            w = min(16, args.width - 16 * bx)
            source[16 * by : 16 * by + h, 16 * bx : 16 * bx + w] = block[:h, :w]
            lines.append(f"{bx} {by} {mv_x} {mv_y}\n")

    # Noise in codes of the 8-bit scale, then impulses
    source = source + np.rint(rng.normal(0.0, args.sigma * scale, source.shape)).astype(np.int64)
    impulses = rng.random(source.shape) < args.impulse
    source[impulses] = rng.choice([0, top], size=int(impulses.sum()))
    source = np.clip(source, 0, top)

    dtype = np.uint8 if args.bits == 8 else np.dtype("<u2")
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    for suffix, data in (("_ref.y", reference), ("_src.y", source)):
        temporary = f"{args.out}{suffix}.{os.getpid()}"
        data.astype(dtype).tofile(temporary)
        os.replace(temporary, args.out + suffix)
    temporary = f"{args.out}_mv.txt.{os.getpid()}"
    with open(temporary, "w") as handle:
        handle.writelines(lines)
    os.replace(temporary, args.out + "_mv.txt")


if __name__ == "__main__":
    main()
