#!/usr/bin/env python3
"""Write stimulus and expected entries for the detection unit testbench."""

import argparse
import math
import random
import sys
from pathlib import Path

from detect_ref import LANES, STATS, Config, expected_entries, fp_code, pack_entry

FACTOR_HALF = fp_code(0, -1)
FACTOR_ONE = fp_code(0, 0)
FACTOR_TWO = fp_code(0, 1)


# Scene pieces
def flat(cfg, level):
    return [[level] * cfg.width for _ in range(cfg.height)]


def add_noise(image, rng, spread):
    for row in image:
        for x in range(len(row)):
            row[x] += rng.randint(-spread, spread)


def add_particle(image, cx, cy, amp, sigma):
    reach = int(3 * sigma) + 1
    for y in range(max(0, int(cy) - reach), min(len(image), int(cy) + reach + 2)):
        for x in range(max(0, int(cx) - reach), min(len(image[0]), int(cx) + reach + 2)):
            image[y][x] += amp * math.exp(-((x - cx) ** 2 + (y - cy) ** 2) / (2 * sigma * sigma))


def scatter(image, rng, count, amp_range, sigma_range):
    height = len(image)
    width = len(image[0])
    for _ in range(count):
        add_particle(image, rng.uniform(0, width - 1), rng.uniform(0, height - 1),
                     rng.uniform(*amp_range), rng.uniform(*sigma_range))


def to_codes(image):
    return [[max(0, min(1023, int(round(value)))) for value in row] for row in image]


# Stream building
class Stream:
    def __init__(self, rng=None, stall_pct=0, line_gap=0, frame_gap=0):
        self.events = []
        self.lines = []
        self.rng = rng
        self.stall_pct = stall_pct
        self.line_gap = line_gap
        self.frame_gap = frame_gap

    def idle(self, cycles):
        if cycles > 0:
            self.events.append(("idle", cycles))
            self.lines.append(f"I {cycles}")

    def reset(self, cycles):
        self.events.append(("reset", cycles))
        self.lines.append(f"R {cycles}")

    def cfg(self, cfg):
        self.events.append(("cfg", cfg))
        self.lines.append(f"C {cfg.pack():024x}")

    def room(self, flag):
        self.events.append(("room", bool(flag)))
        self.lines.append(f"F {int(bool(flag))}")

    def beat(self, tuser, tlast, codes):
        if self.rng is not None and self.rng.randrange(100) < self.stall_pct:
            self.idle(self.rng.randint(1, 4))
        self.events.append(("beat", tuser, tlast, list(codes)))
        data = 0
        for lane in reversed(range(LANES)):
            data = (data << 10) | codes[lane]
        self.lines.append(f"B {tuser} {tlast} {data:010x}")

    def frame(self, cfg, codes, lines=None):
        """Send a frame, optionally cut to a number of whole lines."""
        self.cfg(cfg)
        beats = cfg.width // LANES
        for y, row in enumerate(codes[:lines] if lines is not None else codes):
            for beat in range(beats):
                self.beat(int(y == 0 and beat == 0), int(beat == beats - 1),
                          row[LANES * beat:LANES * beat + LANES])
            if self.rng is not None:
                self.idle(self.rng.randint(0, self.line_gap))
        if self.rng is not None:
            self.idle(self.rng.randint(0, self.frame_gap))


# Cases
def case_random_rows(stream, rng):
    for index in range(4):
        cfg = Config(width=64, height=16, black=rng.randint(0, 200),
                     k=[0x14, FACTOR_HALF, FACTOR_ONE, FACTOR_TWO][index],
                     min_amp=rng.randint(0, 40))
        image = [[rng.randint(0, 1023) for _ in range(cfg.width)] for _ in range(cfg.height)]
        stream.frame(cfg, to_codes(image))


def case_dense_particles(stream, rng):
    for k in (0x14, FACTOR_ONE, FACTOR_HALF):
        cfg = Config(width=128, height=32, black=64, k=k, min_amp=8)
        image = flat(cfg, 140)
        add_noise(image, rng, 6)
        for cy in range(2, cfg.height, 4):
            for cx in range(2, cfg.width, 4):
                add_particle(image, cx + rng.uniform(-1, 1), cy + rng.uniform(-1, 1),
                             rng.uniform(80, 700), rng.uniform(0.6, 1.1))
        stream.frame(cfg, to_codes(image))


def case_wall_glare(stream, rng):
    for ref16 in (1, 0):
        cfg = Config(width=256, height=24, black=64, ref16=ref16)
        image = flat(cfg, 110)
        add_noise(image, rng, 8)
        for row in image:
            for x in range(150, 256):
                row[x] += 450
            for x in range(60, 100):
                row[x] += 780
        scatter(image, rng, 40, (60, 400), (0.7, 1.5))
        stream.frame(cfg, to_codes(image))
        cfg = Config(width=256, height=24, black=64, ref16=ref16)
        image = flat(cfg, 90)
        add_noise(image, rng, 5)
        for y, row in enumerate(image):
            for x in range(cfg.width):
                if 8 <= y < 16 or x > 200:
                    row[x] += 600
        scatter(image, rng, 30, (80, 300), (0.7, 1.5))
        stream.frame(cfg, to_codes(image))


def case_ref_guard(stream, rng):
    for ref16 in (0, 1):
        for guard in range(4):
            cfg = Config(width=96, height=16, black=32, ref16=ref16, guard=guard,
                         k=FACTOR_TWO, censor=fp_code(0, 1), edge=fp_code(4, 1))
            image = flat(cfg, 70)
            add_noise(image, rng, 10)
            scatter(image, rng, 25, (40, 500), (0.6, 1.4))
            stream.frame(cfg, to_codes(image))


def back_to_back_frames(rng):
    frames = []
    for _ in range(5):
        cfg = Config(width=64, height=16, black=48, k=FACTOR_TWO)
        image = flat(cfg, 100)
        add_noise(image, rng, 12)
        scatter(image, rng, 18, (50, 600), (0.6, 1.3))
        frames.append((cfg, to_codes(image)))
    return frames


def case_back_to_back(stream, rng):
    for cfg, codes in back_to_back_frames(rng):
        stream.frame(cfg, codes)


def case_stalls(stream, rng):
    stream.rng = random.Random(7101)
    stream.stall_pct = 30
    stream.line_gap = 6
    stream.frame_gap = 40
    for cfg, codes in back_to_back_frames(rng):
        stream.frame(cfg, codes)


def case_checker(stream, rng):
    for ref16 in (1, 0):
        cfg = Config(width=128, height=16, black=10, ref16=ref16, k=FACTOR_HALF,
                     censor=fp_code(0, 3), min_amp=0)
        image = [[(500 + rng.randint(0, 40)) if x % 2 == 0 and y % 2 == 0 else 100
                  for x in range(cfg.width)] for y in range(cfg.height)]
        stream.frame(cfg, to_codes(image))


def case_width_change(stream, rng):
    """Wider frames follow narrower ones back to back; narrower ones need a gap."""
    for width, gap in ((64, 0), (128, 0), (256, 0), (64, 0), (64, 40), (128, 0), (64, 20),
                       (96, 0), (64, 7), (96, 0), (64, 8)):
        stream.idle(gap)
        cfg = Config(width=width, height=16, black=50, k=FACTOR_TWO, guard=width % 3)
        image = flat(cfg, 90)
        add_noise(image, rng, 10)
        scatter(image, rng, width // 5, (60, 500), (0.6, 1.3))
        stream.frame(cfg, to_codes(image))


def case_reset(stream, rng):
    cfg = Config(width=64, height=16, black=40, k=FACTOR_TWO)
    beats = cfg.width // LANES

    def image():
        picture = flat(cfg, 90)
        add_noise(picture, rng, 10)
        scatter(picture, rng, 14, (60, 500), (0.6, 1.3))
        return to_codes(picture)

    # Reset while the zero row of a finished frame runs
    stream.frame(cfg, image())
    stream.idle(6)
    stream.reset(3)
    # Start of frame in the first cycle after reset, reset in mid-frame
    codes = image()
    stream.cfg(cfg)
    for y in range(7):
        for beat in range(beats if y < 6 else 9):
            stream.beat(int(y == 0 and beat == 0), int(beat == beats - 1),
                        codes[y][LANES * beat:LANES * beat + LANES])
    stream.reset(2)
    # Stray beat in the first cycle after reset, then two frames back to back
    stream.beat(0, 0, [9, 9, 9, 9])
    stream.frame(cfg, image())
    stream.frame(cfg, image())
    # Reset long after traffic, then a last frame
    stream.idle(200)
    stream.reset(5)
    stream.frame(cfg, image())


def random_factor(rng, low, high):
    return fp_code(rng.randint(0, 7), rng.randint(low, high))


def case_random_mix(stream, rng):
    """Random settings, scenes, stalls and blanking, frame after frame."""
    stream.rng = random.Random(rng.randint(0, 1 << 30))
    stream.stall_pct = 15
    stream.line_gap = 3
    stream.frame_gap = 24
    for _ in range(10):
        cfg = Config(width=4 * rng.randint(16, 80), height=rng.randint(16, 22),
                     black=rng.randint(0, 120), ref16=rng.randint(0, 1), guard=rng.randint(0, 3),
                     censor=random_factor(rng, 0, 2), edge=random_factor(rng, 0, 3),
                     k=random_factor(rng, -2, 2), min_amp=rng.randint(0, 60),
                     r1=rng.randint(0, 127), r2=rng.randint(0, 127), rb=rng.randint(0, 127),
                     max_cand=rng.randint(1, 4), gap=rng.randint(0, 3))
        image = flat(cfg, rng.randint(40, 300))
        add_noise(image, rng, rng.randint(0, 30))
        if rng.random() < 0.5:
            start = rng.randint(0, cfg.width - 1)
            level = rng.randint(100, 900)
            for row in image:
                for x in range(start, min(cfg.width, start + rng.randint(8, 60))):
                    row[x] += level
        scatter(image, rng, rng.randint(0, cfg.width // 3), (20, 1200), (0.5, 2.0))
        stream.frame(cfg, to_codes(image))


def case_extreme_factors(stream, rng):
    """Factors over their whole exponent range, with black and min_amp at their ends."""
    stream.rng = random.Random(rng.randint(0, 1 << 30))
    stream.stall_pct = 10
    stream.line_gap = 2
    stream.frame_gap = 24
    for index in range(12):
        cfg = Config(width=4 * rng.randint(16, 48), height=16,
                     black=rng.choice((0, 0, 1023, rng.randint(0, 200))),
                     ref16=index % 2, guard=rng.randint(0, 3),
                     censor=random_factor(rng, -8, 7), edge=random_factor(rng, -8, 7),
                     k=random_factor(rng, -8, 2),
                     min_amp=rng.choice((0, 1, 1023, rng.randint(0, 60))))
        if index == 0:
            image = [[1023] * cfg.width for _ in range(cfg.height)]
        else:
            image = flat(cfg, rng.randint(0, 400))
            add_noise(image, rng, rng.randint(0, 60))
            scatter(image, rng, rng.randint(0, cfg.width // 3), (20, 1500), (0.5, 2.0))
        stream.frame(cfg, to_codes(image))


def case_row_start(stream, rng):
    """Bright particles in the prime block and weaker ones just after it, where the reference
    mean passes from the prime block to the censored window sums."""
    for index in range(8):
        ref16 = index % 2
        cfg = Config(width=64 + 32 * (index % 3), height=48, black=40, ref16=ref16,
                     guard=rng.randint(0, 3), censor=random_factor(rng, 0, 1),
                     edge=fp_code(0, index % 3), k=random_factor(rng, -2, 1),
                     min_amp=rng.randint(0, 20))
        image = flat(cfg, rng.randint(60, 200))
        add_noise(image, rng, rng.randint(2, 20))
        reach = 4 * (9 if ref16 else 7)
        for cy in range(1, cfg.height - 1, 3):
            add_particle(image, rng.uniform(0, 4 * (4 if ref16 else 2) - 1), cy + rng.uniform(-1, 1),
                         rng.uniform(200, 1200), rng.uniform(0.6, 1.4))
            for _ in range(2):
                add_particle(image, rng.uniform(4 * (4 if ref16 else 2), reach),
                             cy + rng.uniform(-1, 1), rng.uniform(20, 400), rng.uniform(0.6, 1.4))
        stream.idle(64)
        stream.frame(cfg, to_codes(image))


def add_cross(image, x, y, centre, arm):
    image[y][x] += centre
    for dx, dy in ((-1, 0), (1, 0), (0, -1), (0, 1)):
        image[y + dy][x + dx] += arm


def case_row_start_prime(stream, rng):
    """Crosses in the first columns of a row, lone ones with the 8-cell window and pairs 5 to 8
    pixels apart with the 16-cell window, each copied 128 pixels further along, then Gaussian
    spots in the prime block. Every raw code is 164 with black 64, so the column sums of a
    flat row are 300."""
    shift = 128
    for guard in range(4):
        for ref16 in (0, 1):
            cfg = Config(width=256, height=48, black=64, ref16=ref16, guard=guard, min_amp=24)
            image = flat(cfg, 164)
            for index, y in enumerate(range(2, cfg.height - 1, 4)):
                left = 1 + (index + 3 * guard) % 15
                columns = [left] if not ref16 else [left, left + rng.randint(5, 8)]
                for x in columns:
                    for offset in (0, shift):
                        add_cross(image, x + offset, y, 260, 94)
            stream.idle(64)
            stream.frame(cfg, to_codes(image))

    # Gaussian spots in the prime block over light noise
    for ref16 in (0, 1):
        cfg = Config(width=256, height=48, black=64, ref16=ref16, guard=rng.randint(0, 3))
        image = flat(cfg, 164)
        add_noise(image, rng, 2)
        for y in range(2, cfg.height - 1, 4):
            cx = rng.uniform(0.5, 15)
            for offset in (0, shift):
                add_particle(image, cx + offset, y + rng.uniform(-0.4, 0.4), 250, 0.75)
                if rng.random() < 0.5:
                    add_particle(image, cx + offset + rng.uniform(5, 8), y, 250, 0.75)
        stream.idle(64)
        stream.frame(cfg, to_codes(image))

    # Lone noise-free spots across the boundary of beats 0 and 1 with the 8-cell window
    centres = (3.5, 3.0, 4.0, 3.25, 3.75, 2.5, 4.5, 3.5)
    for guard in range(1, 4):
        cfg = Config(width=256, height=48, black=64, ref16=0, guard=guard, min_amp=24)
        image = flat(cfg, 164)
        for index, y in enumerate(range(2, cfg.height - 1, 4)):
            cx = centres[index % len(centres)]
            sigma = (0.625, 0.75, 1.0)[(index + guard) % 3]
            for offset in (0, shift):
                add_particle(image, cx + offset, y, 250, sigma)
        stream.idle(64)
        stream.frame(cfg, to_codes(image))


def case_row_start_gaps(stream, rng):
    """Each line pauses after its first few beats, so a row starts while the tail of the row
    before it still drains and then waits with the drain unfinished."""
    for index in range(6):
        ref16 = index % 2
        cfg = Config(width=64 + 32 * (index % 3), height=24, black=40, ref16=ref16,
                     guard=rng.randint(0, 3), k=random_factor(rng, -1, 1), min_amp=8)
        image = flat(cfg, rng.randint(60, 200))
        add_noise(image, rng, rng.randint(4, 16))
        scatter(image, rng, cfg.width // 3, (40, 900), (0.6, 1.4))
        codes = to_codes(image)
        stream.idle(64)
        stream.cfg(cfg)
        beats = cfg.width // LANES
        for y, row in enumerate(codes):
            pause_after = 1 + (y + index) % 6
            for beat in range(beats):
                if beat == pause_after:
                    stream.idle(2 + (y + index) % 5)
                stream.beat(int(y == 0 and beat == 0), int(beat == beats - 1),
                            row[LANES * beat:LANES * beat + LANES])


def case_edge_ties(stream, rng):
    """Half means that meet the edge limit exactly: edge 1.0 on a noisy flat field and edge 2.0
    on a step to twice the level."""
    for index in range(6):
        cfg = Config(width=128, height=32, black=0, ref16=index % 2, guard=rng.randint(0, 3),
                     censor=fp_code(4, 1), edge=fp_code(0, index // 2 % 2),
                     k=random_factor(rng, -3, 0), min_amp=0)
        image = flat(cfg, 100)
        if index // 2 % 2:
            for row in image:
                for x in range(cfg.width // 2, cfg.width):
                    row[x] = 200
        if index < 4:
            add_noise(image, rng, 3)
        scatter(image, rng, 40, (5, 60), (0.6, 1.2))
        stream.idle(64)
        stream.frame(cfg, to_codes(image))


def case_flat_noise(stream, rng):
    """A flat field with one code of noise and a tiny k, so that many local maxima sit one or two
    codes above the background and every rounding of the means decides a peak."""
    for index in range(4):
        cfg = Config(width=128, height=32, black=0, ref16=index % 2, guard=rng.randint(0, 3),
                     k=fp_code(rng.randint(0, 7), -8), min_amp=0)
        image = flat(cfg, 100 + 37 * index)
        add_noise(image, rng, 1 + index // 2)
        stream.idle(64)
        stream.frame(cfg, to_codes(image))


def case_saturation(stream, rng):
    cfg = Config(width=64, height=16, black=20, k=FACTOR_ONE)
    image = flat(cfg, 60)
    add_noise(image, rng, 4)
    for cx, cy in ((10, 3), (30, 8), (50, 12), (0, 0), (63, 15), (20, 15)):
        add_particle(image, cx, cy, 2000, 1.2)
    for x, y in ((40, 4), (41, 4), (44, 10), (44, 11), (5, 9), (6, 10)):
        image[y][x] = 700
    stream.frame(cfg, to_codes(image))


def case_full_width(stream, rng):
    cfg = Config(width=1280, height=16, black=64, k=FACTOR_TWO)
    image = flat(cfg, 120)
    add_noise(image, rng, 10)
    scatter(image, rng, 120, (60, 800), (0.6, 1.5))
    stream.frame(cfg, to_codes(image))


def case_malformed(stream, rng):
    cfg = Config(width=64, height=16, black=40, k=FACTOR_TWO)
    beats = cfg.width // LANES

    def image():
        picture = flat(cfg, 90)
        add_noise(picture, rng, 10)
        scatter(picture, rng, 12, (60, 500), (0.6, 1.3))
        return to_codes(picture)

    def partial(codes, lines, cut, tuser_cut=False, tlast_early=False):
        stream.cfg(cfg)
        for y in range(lines + 1):
            for beat in range(beats):
                first = int(y == 0 and beat == 0)
                data = codes[y][LANES * beat:LANES * beat + LANES]
                if y == lines and beat == cut:
                    if tlast_early:
                        stream.beat(0, 1, data)
                    elif tuser_cut:
                        return
                    else:
                        stream.beat(first, 0, data)
                    return
                stream.beat(first, int(beat == beats - 1), data)

    # Stray beats after reset, then a good frame
    stream.beat(0, 0, [1, 2, 3, 4])
    stream.beat(0, 1, [5, 6, 7, 8])
    stream.frame(cfg, image())
    # Extra line after a frame
    for beat in range(beats):
        stream.beat(0, int(beat == beats - 1), [100, 100, 100, 100])
    # Early tlast in line 5, then the rest of that line
    codes = image()
    partial(codes, 5, 7, tlast_early=True)
    for beat in range(8, beats):
        stream.beat(0, int(beat == beats - 1), codes[5][LANES * beat:LANES * beat + LANES])
    # Missing tlast at the end of line 3
    partial(image(), 3, beats - 1)
    # tuser inside a frame, mid line and at a line start
    partial(image(), 6, 9, tuser_cut=True)
    partial(image(), 4, 0, tuser_cut=True)
    # Frame broken in line 0 takes no number
    partial(image(), 0, 5, tlast_early=True)
    # Ignored frame, then a good one
    stream.frame(Config(width=64, height=16, run=0), image())
    stream.frame(cfg, image())
    # One complete line, broken at the start of the second
    partial(image(), 1, 0, tuser_cut=True)
    stream.frame(cfg, image())


def send_partial(stream, cfg, codes, lines, cut):
    """Send whole lines 0 to lines-1 and the first cut beats of the next, left open."""
    stream.cfg(cfg)
    beats = cfg.width // LANES
    for y in range(lines + 1):
        for beat in range(beats if y < lines else cut):
            stream.beat(int(y == 0 and beat == 0), int(beat == beats - 1),
                        codes[y][LANES * beat:LANES * beat + LANES])


def case_black_breaks(stream, rng):
    """Frames broken in mid-line by the next start of frame, each with its own black level, so
    that the rest of a broken row and the zero row keep the black level of their own frame."""
    for index in range(8):
        cfg = Config(width=64, height=16, black=20 + 30 * index, k=FACTOR_TWO, min_amp=4)
        picture = flat(cfg, 120 + 25 * index)
        add_noise(picture, rng, 6)
        scatter(picture, rng, 14, (60, 500), (0.6, 1.3))
        codes = to_codes(picture)
        if index % 2:
            stream.frame(cfg, codes)
        else:
            send_partial(stream, cfg, codes, 2 + index, 3 + index)


def case_no_room(stream, rng):
    """Starts of frame that find no room in the peak FIFO: one after a complete frame, one inside
    an open frame, one with a new height that ends the run, and room that drops in mid-frame."""

    def image(cfg):
        picture = flat(cfg, 90)
        add_noise(picture, rng, 10)
        scatter(picture, rng, 12, (60, 500), (0.6, 1.3))
        return to_codes(picture)

    cfg = Config(width=64, height=16, black=40, k=FACTOR_TWO)
    taller = Config(width=64, height=20, black=40, k=FACTOR_TWO)
    stream.frame(cfg, image(cfg))
    stream.room(0)
    stream.frame(cfg, image(cfg))
    stream.room(1)
    stream.frame(cfg, image(cfg))
    send_partial(stream, cfg, image(cfg), 5, 7)
    stream.room(0)
    stream.frame(cfg, image(cfg))
    stream.room(1)
    stream.frame(cfg, image(cfg))
    stream.room(0)
    stream.frame(taller, image(taller))
    stream.room(1)
    stream.frame(taller, image(taller))
    codes = image(taller)
    send_partial(stream, taller, codes, 8, 0)
    stream.room(0)
    beats = taller.width // LANES
    for y in range(8, taller.height):
        for beat in range(beats):
            stream.beat(0, int(beat == beats - 1), codes[y][LANES * beat:LANES * beat + LANES])
    stream.room(1)
    stream.frame(taller, image(taller))


def case_stop_order(stream, rng):
    """Run ends against the frames around them, mostly with no blanking."""

    def image(cfg):
        picture = flat(cfg, 90)
        add_noise(picture, rng, 10)
        scatter(picture, rng, cfg.width // 5, (60, 500), (0.6, 1.3))
        return to_codes(picture)

    def config(width, height, run=1):
        return Config(width=width, height=height, black=40, k=FACTOR_TWO, run=run)

    # Run 0 while the zero row of the last frame runs, then run 0 again
    for _ in range(2):
        stream.frame(config(64, 16), image(config(64, 16)))
    stream.frame(config(64, 16, run=0), image(config(64, 16)))
    stream.frame(config(64, 16, run=0), image(config(64, 16)))

    # New run, then a height change that starts the next run at once
    stream.frame(config(64, 16), image(config(64, 16)))
    stream.frame(config(64, 20), image(config(64, 20)))

    # A wider frame breaks the open one, then a narrower one comes too early and is ignored
    send_partial(stream, config(64, 20), image(config(64, 20)), 3, 5)
    stream.frame(config(96, 20), image(config(96, 20)))
    stream.frame(config(64, 16), image(config(64, 16)))
    stream.idle(30)
    stream.frame(config(64, 16), image(config(64, 16)))

    # One-line frames, each broken by a start of frame of another height
    for height in (16, 17, 16, 17, 16, 17):
        send_partial(stream, config(64, height), image(config(64, height)), 1, 0)

    # A frame broken in line 0 takes no number and cannot end a run
    send_partial(stream, config(64, 24), image(config(64, 24)), 0, 5)
    send_partial(stream, config(64, 24), image(config(64, 24)), 0, 9)
    stream.frame(config(64, 16), image(config(64, 16)))

    # Run 0 breaks a frame in its second line
    send_partial(stream, config(64, 16), image(config(64, 16)), 1, 6)
    stream.frame(config(64, 16, run=0), image(config(64, 16)))
    stream.frame(config(64, 16), image(config(64, 16)))
    stream.idle(3)
    stream.frame(config(64, 16, run=0), image(config(64, 16)))
    stream.idle(40)
    stream.frame(config(128, 16), image(config(128, 16)))
    stream.reset(3)
    stream.frame(config(64, 16), image(config(64, 16)))
    stream.frame(config(64, 18), image(config(64, 18)))

    # Reset while a run end waits for its frame, then a run end in the first cycle after it
    stream.frame(config(64, 16), image(config(64, 16)))
    stream.beat(1, 0, [5, 5, 5, 5])
    stream.frame(config(64, 16, run=0), image(config(64, 16)))
    stream.reset(2)
    stream.frame(config(64, 16, run=0), image(config(64, 16)))
    stream.frame(config(64, 16), image(config(64, 16)))
    stream.frame(config(64, 16, run=0), image(config(64, 16)))


CASES = {
    "random_rows": case_random_rows,
    "dense_particles": case_dense_particles,
    "wall_glare": case_wall_glare,
    "ref_guard": case_ref_guard,
    "back_to_back": case_back_to_back,
    "stalls": case_stalls,
    "checker": case_checker,
    "reset": case_reset,
    "random_mix_a": case_random_mix,
    "random_mix_b": case_random_mix,
    "random_mix_c": case_random_mix,
    "width_change": case_width_change,
    "saturation": case_saturation,
    "full_width": case_full_width,
    "malformed": case_malformed,
    "stop_order": case_stop_order,
    "extreme_factors": case_extreme_factors,
    "row_start": case_row_start,
    "row_start_gaps": case_row_start_gaps,
    "edge_ties": case_edge_ties,
    "flat_noise": case_flat_noise,
    "black_breaks": case_black_breaks,
    "no_room": case_no_room,
    "row_start_prime": case_row_start_prime,
}

# Stalled copies of some cases, which must give the same entries
STALLED = ("wall_glare", "ref_guard", "checker", "malformed", "stop_order")
for _name in STALLED:
    CASES[_name + "_stall"] = CASES[_name]


SEEDS = {name: 4200 + index for index, name in enumerate(CASES)}
SEEDS["stalls"] = SEEDS["back_to_back"]
SEEDS.update({name + "_stall": SEEDS[name] for name in STALLED})


def write_case(name, out_dir):
    rng = random.Random(SEEDS[name])
    stream = Stream()
    if name.endswith("_stall"):
        stream = Stream(random.Random(SEEDS[name] + 1), stall_pct=25, line_gap=5, frame_gap=30)
    CASES[name](stream, rng)
    stream.idle(64)
    for key in STATS:
        STATS[key] = 0
    entries, frames, errors, peaks = expected_entries(stream.events)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / f"{name}.stim").write_text("\n".join(stream.lines) + "\n")
    lines = [f"S {frames} {errors}"]
    lines += ["R" if kind == "reset" else f"E {pack_entry(kind, payload):019x}"
              for kind, payload in entries]
    (out_dir / f"{name}.exp").write_text("\n".join(lines) + "\n")
    print(f"case {name}: {len(stream.events)} events, {frames} frames, "
          f"{peaks} peaks, {errors} input errors, "
          + ", ".join(f"{value} {key}" for key, value in STATS.items()), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("cases", nargs="*", default=list(CASES))
    args = parser.parse_args()
    for name in args.cases:
        if name not in CASES:
            sys.exit(f"unknown case {name}")
        write_case(name, args.out)


if __name__ == "__main__":
    main()
