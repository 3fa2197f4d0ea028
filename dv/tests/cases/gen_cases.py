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
    "pan_step",
    "flare",
    "random_noise",
    "all_zero",
    "saturated",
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


def frames_of(case, rng, height, width, count, sigma, step_at):
    if case == "pan_step":
        # a window moving over a wider scene, so that every picture costs bits
        margin = 2 * count + 16
        luma, cb, cr = scene(rng, height + margin, width + 2 * margin)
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
        elif case == "pan_step":
            # whole-pel steps, so that the pictures before the step cost about the same
            dx = 8 + 2 * n
            dy = 8 + n
            frame_y = shifted(luma, -dx, -dy)[:height, :width]
            frame_cb = shifted(cb, -dx / 2, -dy / 2)[: height // 2, : width // 2]
            frame_cr = shifted(cr, -dx / 2, -dy / 2)[: height // 2, : width // 2]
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
