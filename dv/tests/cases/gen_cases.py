#!/usr/bin/env python3
"""Write synthetic NV12 test sequences for the encoder and its reference model."""

import argparse
from pathlib import Path

import numpy as np

CASES = (
    "moving_figure",
    "pan",
    "static_noise",
    "illumination_step",
    "illumination_off",
    "pan_step",
    "right_detail",
    "walk_through",
    "detail_pan",
    "flare",
    "random_noise",
    "all_zero",
    "saturated",
    "diagonal",
    "diagonal_noise",
    "reveal",
    "pcm_skip",
    "pcm_skip_coded",
)


def smooth_field(rng, height, width, scale):
    """Random texture with detail down to about `scale` pixels, values roughly 0 to 1."""
    noise = rng.standard_normal((height, width))
    fy = np.fft.fftfreq(height)[:, None]
    fx = np.fft.fftfreq(width)[None, :]
    weight = np.exp(-((fx * scale) ** 2 + (fy * scale) ** 2))
    field = np.real(np.fft.ifft2(np.fft.fft2(noise) * weight))
    field -= field.min()
    return field / max(field.max(), 1e-9)


def scene(rng, height, width):
    """A porch-like still picture: broad shading, texture and a few hard edges."""
    y, x = np.mgrid[0:height, 0:width]
    luma = 60 + 90 * smooth_field(rng, height, width, 24) + 40 * smooth_field(rng, height, width, 4)
    luma += 30 * ((x // 24 + y // 18) % 2)
    luma[height * 2 // 3 :, :] *= 0.7
    cb = 128 + 20 * (smooth_field(rng, height // 2, width // 2, 16) - 0.5)
    cr = 128 + 20 * (smooth_field(rng, height // 2, width // 2, 16) - 0.5)
    return luma, cb, cr


def to_nv12(luma, cb, cr):
    height, width = luma.shape
    out = np.empty(height * width * 3 // 2, dtype=np.uint8)
    out[: height * width] = np.clip(np.rint(luma), 0, 255).astype(np.uint8).ravel()
    chroma = np.empty((height // 2, width), dtype=np.uint8)
    chroma[:, 0::2] = np.clip(np.rint(cb), 0, 255).astype(np.uint8)
    chroma[:, 1::2] = np.clip(np.rint(cr), 0, 255).astype(np.uint8)
    out[height * width :] = chroma.ravel()
    return out


def shifted(plane, dx, dy):
    """The plane moved by a fractional offset, bilinear, edges repeated."""
    height, width = plane.shape
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    sx = np.clip(x - dx, 0, width - 1)
    sy = np.clip(y - dy, 0, height - 1)
    x0 = np.floor(sx).astype(int)
    y0 = np.floor(sy).astype(int)
    x1 = np.minimum(x0 + 1, width - 1)
    y1 = np.minimum(y0 + 1, height - 1)
    fx = sx - x0
    fy = sy - y0
    top = plane[y0, x0] * (1 - fx) + plane[y0, x1] * fx
    bottom = plane[y1, x0] * (1 - fx) + plane[y1, x1] * fx
    return top * (1 - fy) + bottom * fy


def detail(rng, height, width):
    """Near-white random texture of a standard deviation of 20 over broad shading, so that new
    content enters at the edges of a pan in every picture."""
    fine = smooth_field(rng, height, width, 1)
    broad = smooth_field(rng, height, width, 20)
    luma = 110 + 25 * (broad - broad.mean()) / broad.std() + 20 * (fine - fine.mean()) / fine.std()
    cb = 128 + 40 * (smooth_field(rng, height // 2, width // 2, 3) - 0.5)
    cr = 128 + 40 * (smooth_field(rng, height // 2, width // 2, 3) - 0.5)
    return luma, cb, cr


def stripes(rng, height, width, cell, phase):
    """Hard-edged stripes of a random angle and period in every cell, and three long edges."""
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    rows, cols = height // cell + 1, width // cell + 1
    angle = rng.uniform(0, np.pi, (rows, cols))[y.astype(int) // cell, x.astype(int) // cell]
    period = rng.uniform(3, 8, (rows, cols))[y.astype(int) // cell, x.astype(int) // cell]
    along = x * np.cos(angle) + y * np.sin(angle)
    luma = 45 * np.sign(np.sin(2 * np.pi * along / period + phase))
    for _ in range(3):
        slope = rng.uniform(-2, 2)
        offset = rng.uniform(0, width)
        luma += rng.choice((-40, 40)) * (x - slope * y > offset)
    return luma


def diagonal(rng, height, width, n):
    """Fine oriented texture over soft shading; every frame has a new pattern."""
    luma = 70 + 60 * smooth_field(rng, height, width, 16)
    luma += stripes(rng, height, width, 8, 0.7 * n)
    cb = 128 + 30 * (smooth_field(rng, height // 2, width // 2, 6) - 0.5)
    cr = 128 + 30 * (smooth_field(rng, height // 2, width // 2, 6) - 0.5)
    return luma, cb, cr


def reveal(rng, height, width, count):
    """A still left part, a pan on the right and, from the second frame on, new oriented texture
    in the middle with new smooth content below it. The rest is an exact copy, so those MBs skip."""
    third = 16 * max(1, round(width / 48))
    middle = slice(third, min(2 * third, width))
    right = 2 * third
    luma = 60 + 120 * smooth_field(rng, height, width, 24)
    cb = 128 + 24 * (smooth_field(rng, height // 2, width // 2, 12) - 0.5)
    cr = 128 + 24 * (smooth_field(rng, height // 2, width // 2, 12) - 0.5)
    pan = 50 + 150 * smooth_field(rng, height, width + 4 * count, 5)
    for n in range(count):
        frame_y, frame_cb, frame_cr = luma.copy(), cb.copy(), cr.copy()
        frame_y[:, right:] = pan[:, right - 2 * n : width - 2 * n]
        if n > 0:
            top = min(16, height)
            bottom = max(top, height - 16)
            new_y, new_cb, new_cr = diagonal(rng, height, width, n)
            frame_y[top:bottom, middle] = new_y[top:bottom, middle]
            frame_cb[top // 2 : bottom // 2, third // 2 : right // 2] = new_cb[
                top // 2 : bottom // 2, third // 2 : right // 2
            ]
            frame_cr[top // 2 : bottom // 2, third // 2 : right // 2] = new_cr[
                top // 2 : bottom // 2, third // 2 : right // 2
            ]
            # the left neighbour's last column carried across, which horizontal prediction of
            # the whole MB matches
            frame_y[bottom:, middle] = frame_y[bottom:, third - 1 : third]
            edge = third // 2 - 1
            for plane in (frame_cb, frame_cr):
                column = plane[bottom // 2 :, edge : edge + 1]
                plane[bottom // 2 :, third // 2 : right // 2] = column
        yield frame_y, frame_cb, frame_cr


def pcm_skip(rng, height, width, count, coded_first=False):
    """A bright still picture, then binary noise in the top and bottom MB rows and one changed MB
    at the end of MB row 2. The noise is too large for the row QPs of rate control to code within
    3,200 bits at the bottom, while the still rows above keep the QP of row 2. With coded_first the
    first MB of the bottom row is changed like the MB of row 2 instead of noisy, so that it is
    coded with the QP of its row and the I_PCM MBs after it take that QP as their prediction."""
    y, x = np.mgrid[0:height, 0:width]
    luma = 246 + 4 * np.sin(x / 9.0) + 2 * np.cos(y / 13.0)
    cb = np.full((height // 2, width // 2), 120.0)
    cr = np.full((height // 2, width // 2), 136.0)
    yield luma, cb, cr
    bottom = 16 * ((height - 1) // 16)
    for _ in range(1, count):
        frame_y, frame_cb, frame_cr = luma.copy(), cb.copy(), cr.copy()
        for top in (0, bottom):
            frame_y[top : top + 16, :] = 255 * rng.integers(0, 2, (min(16, height - top), width))
            rows = slice(top // 2, top // 2 + 8)
            frame_cb[rows, :] = 255 * rng.integers(0, 2, frame_cb[rows, :].shape)
            frame_cr[rows, :] = 255 * rng.integers(0, 2, frame_cr[rows, :].shape)
        changed = (slice(32, 48), slice(width - 16, width))
        frame_y[changed] = luma[changed] - 40 + 3 * (x[changed] % 5)
        if coded_first:
            first = (slice(bottom, bottom + 16), slice(0, 16))
            frame_y[first] = luma[first] - 40 + 3 * (x[first] % 5)
            for plane, source in ((frame_cb, cb), (frame_cr, cr)):
                plane[bottom // 2 : bottom // 2 + 8, :8] = source[bottom // 2 : bottom // 2 + 8, :8]
        yield frame_y, frame_cb, frame_cr


def frames_of(case, rng, height, width, count, sigma, step_at):
    if case in ("pcm_skip", "pcm_skip_coded"):
        yield from pcm_skip(rng, height, width, count, case == "pcm_skip_coded")
        return
    if case == "reveal":
        yield from reveal(rng, height, width, count)
        return
    if case in ("diagonal", "diagonal_noise"):
        # noise from nothing at the left edge to 10 times sigma at the right
        scale = 10 * sigma * np.arange(width)[None, :] / max(width - 1, 1)
        for n in range(count):
            frame = diagonal(rng, height, width, n)
            if case == "diagonal_noise":
                frame = (frame[0] + rng.normal(0, 1, frame[0].shape) * scale, frame[1], frame[2])
            yield frame
        return
    if case in ("pan_step", "right_detail"):
        # a window moving over a wider scene, so that every picture costs bits
        margin = 2 * count + 16
        luma, cb, cr = scene(rng, height + margin, width + 2 * margin)
    elif case == "detail_pan":
        luma, cb, cr = detail(rng, height + 2 * (count // 8 + 1), width + 8 * count)
    else:
        luma, cb, cr = scene(rng, height, width)
    y, x = np.mgrid[0:height, 0:width]
    cy, cx = np.mgrid[0 : height // 2, 0 : width // 2]
    shapes = ((height, width), (height // 2, width // 2), (height // 2, width // 2))
    for n in range(count):
        if case == "all_zero":
            yield tuple(np.zeros(shape) for shape in shapes)
            continue
        if case == "saturated":
            yield tuple(np.full(shape, 255.0) for shape in shapes)
            continue
        if case == "random_noise":
            yield tuple(rng.integers(0, 256, shape).astype(np.float64) for shape in shapes)
            continue

        frame_y, frame_cb, frame_cr = luma.copy(), cb.copy(), cr.copy()
        if case == "moving_figure":
            # a person-sized blob walking across the picture
            fx = width * (0.15 + 0.7 * n / max(count - 1, 1))
            fy = height * 0.55
            rx, ry = max(width // 10, 6), max(height // 4, 8)
            inside = ((x - fx) / rx) ** 2 + ((y - fy) / ry) ** 2 < 1
            frame_y[inside] = 200 + 20 * np.sin(y[inside] / 3.0)
            inside_c = ((2 * cx - fx) / rx) ** 2 + ((2 * cy - fy) / ry) ** 2 < 1
            frame_cb[inside_c] = 100
            frame_cr[inside_c] = 170
        elif case == "pan":
            frame_y = shifted(luma, 1.75 * n, 0.5 * n)
            frame_cb = shifted(cb, 0.875 * n, 0.25 * n)
            frame_cr = shifted(cr, 0.875 * n, 0.25 * n)
        elif case == "illumination_step":
            if n >= step_at:
                frame_y = 40 + 1.5 * frame_y
        elif case == "illumination_off":
            if n < step_at:
                frame_y = 40 + 1.5 * frame_y
        elif case == "pan_step":
            # whole-pel steps, so that the pictures before the step cost about the same
            dx = 8 + 2 * n
            dy = 8 + n
            frame_y = shifted(luma, -dx, -dy)[:height, :width]
            frame_cb = shifted(cb, -dx / 2, -dy / 2)[: height // 2, : width // 2]
            frame_cr = shifted(cr, -dx / 2, -dy / 2)[: height // 2, : width // 2]
            if n >= step_at:
                frame_y = 40 + 1.5 * frame_y
        elif case == "detail_pan":
            # 7 pixels right every picture and 1 down every fourth, seen through a window that
            # starts at the far corner of the texture, so that no repeated edge comes into view
            left, top = 8 * count, 2 * (count // 8 + 1)
            dx, dy = 7 * n, n // 4
            frame_y = luma[top - dy : top - dy + height, left - dx : left - dx + width]
            chroma = (slice(top // 2, (top + height) // 2), slice(left // 2, (left + width) // 2))
            frame_cb = shifted(cb, dx / 2, dy / 2)[chroma]
            frame_cr = shifted(cr, dx / 2, dy / 2)[chroma]
            if n >= step_at:
                frame_y = frame_y + 50
        elif case == "right_detail":
            # the pan of pan_step in the right half of every row, smooth shading in the left half
            dx = 8 + 2 * n
            dy = 8 + n
            frame_y = shifted(luma, -dx, -dy)[:height, :width]
            frame_cb = shifted(cb, -dx / 2, -dy / 2)[: height // 2, : width // 2]
            frame_cr = shifted(cr, -dx / 2, -dy / 2)[: height // 2, : width // 2]
            half = 16 * (width // 32)
            frame_y[:, :half] = 100 + 40 * y[:, :half] / height
            frame_cb[:, : half // 2] = 128
            frame_cr[:, : half // 2] = 128
            if n >= step_at:
                frame_y = 40 + 1.5 * frame_y
        elif case == "walk_through":
            # a textured figure a quarter of the width wide that crosses the picture in nine of
            # every twelve pictures
            rows = slice(height // 8, height - height // 8)
            across = x[rows] - (width // 8) * (n % 12) + width // 4
            down = y[rows] - height // 8
            figure = 128 + 70 * np.sin(across / 2.3) * np.cos(down / 3.1)
            inside = (across >= 0) & (across < width // 4)
            frame_y[rows] = np.where(inside, figure, frame_y[rows])
            if n >= step_at:
                frame_y = 40 + 1.5 * frame_y
        elif case == "flare":
            radius = (0.1 + 0.6 * n / max(count - 1, 1)) * min(height, width)
            distance = np.hypot(x - width * 0.6, y - height * 0.35)
            frame_y = frame_y + 400 * np.exp(-((distance / radius) ** 2))
        frame_y = frame_y + rng.normal(0, sigma, frame_y.shape)
        yield frame_y, frame_cb, frame_cr


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", type=Path, help="folder for the .nv12 files")
    parser.add_argument("--size", default="176x144", help="WIDTHxHEIGHT, even")
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sigma", type=float, default=4.0, help="sensor noise, luma levels")
    parser.add_argument(
        "--step-at", type=int, help="first brighter picture of the step cases, default: half way"
    )
    parser.add_argument("--case", action="append", choices=CASES, help="default: every case")
    args = parser.parse_args()

    width, height = (int(v) for v in args.size.split("x"))
    if width % 2 or height % 2:
        parser.error("width and height must be even")
    step_at = args.frames // 2 if args.step_at is None else args.step_at
    args.out.mkdir(parents=True, exist_ok=True)
    for case in args.case or CASES:
        rng = np.random.default_rng(args.seed)
        path = args.out / f"{case}_{width}x{height}.nv12"
        with path.open("wb") as handle:
            for frame in frames_of(case, rng, height, width, args.frames, args.sigma, step_at):
                handle.write(to_nv12(*frame).tobytes())
        print(path)


if __name__ == "__main__":
    main()
