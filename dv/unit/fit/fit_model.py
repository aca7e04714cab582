#!/usr/bin/env python3
"""Fit reference and stimulus for the apv_fit unit testbench."""

import argparse
import math
import pathlib
import random
import sys

# Entry kinds of the peak FIFO and the fit output
PEAK, SOF, EOF, STOP = 0, 1, 2, 3

# Testbench pacing modes
PACED, BURST, JUNK = 0, 1, 2

FIFO_PEAKS = 640
LOG_TABLE = [math.floor(256 * math.log2(1 + i / 32) + 0.5) for i in range(33)]


def log2_fixed(value):
    u = max(value, 1)
    n = u.bit_length() - 1
    t = (u << (9 - n)) - 512
    i, f = t >> 4, t & 15
    return 256 * n + LOG_TABLE[i] + (((LOG_TABLE[i + 1] - LOG_TABLE[i]) * f + 8) >> 4)


def qdiv(num, den):
    if den == 0:
        return 0
    q = abs(num) * 128 // abs(den)
    d = (q + 2) >> 2
    if (num < 0) != (den < 0):
        d = -d
    return max(-16, min(16, d))


def fit_peak(peak, width, height):
    """Return (X, Y, amp, sat, fallback) of one peak."""
    centre, left, right, up, down = peak["cross"]
    fallback = peak["sat"] or peak["border"]
    if fallback:
        dx = qdiv(right - left, left + centre + right)
        dy = qdiv(down - up, up + centre + down)
    else:
        a, b, c = log2_fixed(left), log2_fixed(centre), log2_fixed(right)
        dx = qdiv(a - c, 2 * (a - 2 * b + c))
        a, c = log2_fixed(up), log2_fixed(down)
        dy = qdiv(a - c, 2 * (a - 2 * b + c))
    x = min(max(32 * peak["x"] + dx, 0), 32 * (width - 1))
    y = min(max(32 * peak["y"] + dy, 0), 32 * (height - 1))
    return x, y, centre, int(peak["sat"]), int(fallback)


# Bit packing of the package structs
def pack_peak(peak):
    cross = 0
    for k, value in enumerate(peak["cross"]):
        cross |= value << (10 * k)
    return (peak["x"] << 62) | (peak["y"] << 52) | (cross << 2) | (int(peak["sat"]) << 1) \
        | int(peak["border"])


def pack_ctx(frame, width, height, link):
    return (frame << 48) | (width << 37) | (height << 26) | link


def pack_eof_info(truncated, fifo_drops):
    return (truncated << 20) | fifo_drops


def pack_fit_eof(truncated, fifo_drops, cap_drops):
    return (truncated << 40) | (fifo_drops << 20) | cap_drops


def pack_record(x, y, amp, sat, fallback):
    return (x << 28) | (y << 12) | (amp << 2) | (sat << 1) | fallback


# Peak generators
def gaussian_peak(rng, width, height, border_ok=False):
    centre = rng.randint(2, 1022)
    left = rng.randint(0, centre - 1)
    up = rng.randint(0, centre - 1)
    right = rng.randint(0, centre)
    down = rng.randint(0, centre)
    x = rng.randint(1, width - 2)
    y = rng.randint(1, height - 2)
    return dict(x=x, y=y, cross=[centre, left, right, up, down], sat=False, border=False)


def border_peak(rng, width, height):
    peak = gaussian_peak(rng, width, height)
    side = rng.choice(["left", "right", "top", "bottom", "corner"])
    cross = peak["cross"]
    if side in ("left", "corner"):
        peak["x"] = 0
        cross[1] = 0
    if side == "right":
        peak["x"] = width - 1
        cross[2] = 0
    if side in ("top", "corner"):
        peak["y"] = 0
        cross[3] = 0
    if side == "bottom":
        peak["y"] = height - 1
        cross[4] = 0
    peak["border"] = True
    return peak


def saturated_peak(rng, width, height):
    peak = gaussian_peak(rng, width, height)
    black = rng.randint(0, 100)
    peak["cross"][0] = 1023 - black
    peak["cross"][1:] = [rng.randint(0, 1023 - black) for _ in range(4)]
    peak["sat"] = True
    return peak


def arbitrary_peak(rng, width, height):
    """Values no detector produces, to reach the clamps and the divider limits."""
    return dict(x=rng.randint(0, width - 1), y=rng.randint(0, height - 1),
                cross=[rng.choice([0, 1, 2, rng.randint(0, 1023)]) for _ in range(5)],
                sat=rng.random() < 0.3, border=rng.random() < 0.3)


def flat_peak(rng, width, height):
    """Zero denominators: flat logarithms or an all-zero cross."""
    value = rng.choice([0, 1, rng.randint(0, 1023)])
    fallback = rng.random() < 0.5
    if fallback:
        value = 0
    return dict(x=rng.randint(1, width - 2), y=rng.randint(1, height - 2), cross=[value] * 5,
                sat=fallback, border=False)


def build(seed, max_particles):
    rng = random.Random(seed)
    entries = []   # (kind, payload, mode)
    expected = []  # (kind, payload, mode)
    link = rng.getrandbits(26)
    frame_number = 0

    def frame(peaks, width, height, mode, truncated=0, capped=True):
        nonlocal frame_number
        ctx = pack_ctx(frame_number, width, height, link)
        entries.append((SOF, ctx, mode))
        expected.append((SOF, ctx, mode))
        taken = 0
        cap_drops = 0
        for peak in peaks:
            entries.append((PEAK, pack_peak(peak), mode))
            if capped and taken >= max_particles:
                cap_drops += 1
                continue
            taken += 1
            expected.append((PEAK, pack_record(*fit_peak(peak, width, height)), mode))
        entries.append((EOF, pack_eof_info(truncated, rng.getrandbits(20)), mode))
        expected.append((EOF, pack_fit_eof(truncated, 0, cap_drops), mode))
        frame_number += 1

    def peaks_of(maker, count, width, height):
        return [maker(rng, width, height) for _ in range(count)]

    # Ordinary Gaussian peaks at full size
    frame(peaks_of(gaussian_peak, 400, 1280, 1024), 1280, 1024, PACED)

    # Saturated and border peaks on a small frame
    mixed = []
    for _ in range(300):
        maker = rng.choice([gaussian_peak, border_peak, saturated_peak])
        mixed.append(maker(rng, 64, 16))
    frame(mixed, 64, 16, PACED, truncated=1)

    # Zero denominators and arbitrary values
    frame(peaks_of(flat_peak, 100, 200, 100), 200, 100, PACED)
    frame(peaks_of(arbitrary_peak, 400, 64, 16), 64, 16, PACED)

    # Divider corners: zero and tiny Gaussian denominators, large numerators, clamps
    corners = []
    for centre in (32, 33, 31, 34, 40, 64, 65):
        for left, right in ((1023, 0), (0, 1023), (1023, 1), (2, 1023)):
            for y in (0, 7, 15):
                corners.append(dict(x=rng.choice([0, 5, 63]), y=y,
                                    cross=[centre, left, right, right, left], sat=False,
                                    border=False))
    corners.append(dict(x=63, y=15, cross=[0, 0, 1023, 0, 1023], sat=True, border=True))
    corners.append(dict(x=0, y=0, cross=[0, 1023, 0, 1023, 0], sat=True, border=True))
    frame(corners, 64, 16, PACED)

    # Empty frame, then a stop marker
    frame([], 320, 240, PACED)
    stop = rng.getrandbits(73)
    entries.append((STOP, stop, PACED))
    expected.append((STOP, stop & ((1 << 72) - 1), PACED))

    # Cap: more peaks than MAX_PARTICLES, paced so that the FIFO never fills
    frame(peaks_of(gaussian_peak, max_particles + 77, 1280, 1024), 1280, 1024, PACED)

    # Burst: more peaks than the FIFO holds, two a cycle
    burst = FIFO_PEAKS + 260
    assert burst < max_particles
    frame(peaks_of(gaussian_peak, burst, 1280, 1024), 1280, 1024, BURST)
    frame(peaks_of(gaussian_peak, 30, 1280, 1024), 1280, 1024, PACED)

    # Junk traffic cut by a reset, then a clean frame
    for _ in range(120):
        kind = rng.choice([PEAK, PEAK, PEAK, SOF, EOF])
        entries.append((kind, rng.getrandbits(73) if kind != PEAK else
                        pack_peak(gaussian_peak(rng, 1280, 1024)), JUNK))
    frame_number = 0
    frame(peaks_of(gaussian_peak, 50, 1280, 1024) + peaks_of(border_peak, 20, 1280, 1024),
          1280, 1024, PACED)

    # Markers past the peak limit: a burst fills the FIFO, then empty frames back to back, whose
    # markers always enter and take the fill past the limit that lets ingest start a frame
    frame(peaks_of(gaussian_peak, FIFO_PEAKS + 60, 1280, 1024), 1280, 1024, BURST)
    for _ in range(8):
        frame([], 64, 16, BURST)
    return entries, expected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", default="fit_unit_seed_one")
    parser.add_argument("--max-particles", type=int, default=1024)
    args = parser.parse_args()

    entries, expected = build(args.seed, args.max_particles)
    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "entries.txt", "w") as handle:
        for kind, payload, mode in entries:
            handle.write(f"{kind} {payload:019x} {mode}\n")
    with open(args.out / "expected.txt", "w") as handle:
        for kind, payload, mode in expected:
            handle.write(f"{kind} {payload:018x} {mode}\n")
    peaks = sum(1 for kind, _, mode in entries if kind == PEAK and mode != JUNK)
    print(f"fit_model: {len(entries)} entries ({peaks} peaks), {len(expected)} expected outputs"
          f" in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
