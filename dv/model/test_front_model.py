#!/usr/bin/env python3
# Front-end model unit tests

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import apv_front_model as front  # noqa: E402
import apv_regs_model as regs  # noqa: E402

DEFAULT_DETECT = {
    "ref16": 1,
    "guard": 2,
    "censor": 0x0C,
    "edge": 0x10,
    "k": 0x14,
    "min_amp": 24,
    "black": 64,
}


def detect_cfg(**changes):
    cfg = dict(DEFAULT_DETECT)
    cfg.update(changes)
    return cfg


# Factors and scaling


def test_float_codes():
    assert [regs.fp_encode(value) for value in (3.0, 4.0, 6.0, 2.5, 20.0)] == [0x0C, 0x10, 0x14, 0x0A, 0x22]
    assert regs.fp_value(0x17) == 7.5
    assert regs.fp_value(0x27) == 30.0
    assert regs.fp_value(0x78) == 0.5


def test_scale():
    assert regs.scale(100, 0x0C) == 300
    assert regs.scale(7, 0x0C) == 21
    assert regs.scale(7, 0x0A) == 17
    assert regs.scale(7, 0x78) == 3
    assert regs.scale(1000, 0x22) == 20000
    assert regs.scale(100000, 0x3F) == (1 << 24) - 1
    assert list(regs.scale(np.array([1, 2, 3]), 0x14)) == [6, 12, 18]


def test_radius_squared():
    assert regs.radius_sq(0x14) == 36 * 1024
    assert regs.radius_sq(0x0A) == 6400
    assert regs.radius_sq(0x22) == 400 * 1024
    assert regs.radius_sq(0x78) == 256


# Register corrections


def test_register_corrections():
    registers = regs.RegisterFile()
    registers.write(0x08, (8 << 16) | 66)
    assert registers.shadow["width"] == 64 and registers.shadow["height"] == 16
    registers.write(0x08, (2000 << 16) | 1283)
    assert registers.shadow["width"] == 1280 and registers.shadow["height"] == 1024
    registers.write(0x08, (30 << 16) | 2)
    assert registers.shadow["width"] == 64 and registers.shadow["height"] == 30
    registers.write(0x1C, (3 << 8) | 0)
    assert registers.shadow["max_cand"] == 1 and registers.shadow["gap"] == 3
    registers.write(0x1C, 7)
    assert registers.shadow["max_cand"] == 4
    registers.write(0x18, (0x28 << 16) | (0x1F << 8) | 0x18)
    assert registers.read(0x18) == (0x24 << 16) | (0x17 << 8) | 0x17
    registers.write(0x18, (0x25 << 16) | (0x78 << 8) | 0x17)
    assert registers.read(0x18) == (0x24 << 16) | (0x78 << 8) | 0x17
    registers.write(0x18, (0x24 << 16) | (0x78 << 8) | 0x17)
    assert registers.read(0x18) == (0x24 << 16) | (0x78 << 8) | 0x17
    registers.write(0x18, (0x23 << 16) | (0x0A << 8) | 0x14)
    assert registers.read(0x18) == (0x23 << 16) | (0x0A << 8) | 0x14
    assert registers.write(0x30, 1) == 2 and registers.read(0x30) == 0
    assert registers.write(0x88, 1) == 0 and registers.read(0x88) == 0
    assert registers.write(0x8C, 1) == 2
    assert registers.read(0x00) == 0x41505610


def test_irq_enable_bits():
    registers = regs.RegisterFile()
    registers.write(0x24, 0xFFFFFFFF)
    assert registers.read(0x24) == 0x1F


def test_register_strobes():
    registers = regs.RegisterFile()
    registers.write(0x14, 0x00FFFFFF, strobe=0x2)
    assert registers.shadow["censor"] == 0x0C and registers.shadow["edge"] == 0x7F and registers.shadow["k"] == 0x14


# Logarithm and quotient


def test_log2_table():
    table = front.LOG2_TABLE
    assert table[0] == 0 and table[32] == 256
    assert table[1] == 11 and table[16] == 150 and table[31] == 250


def test_log2_values():
    assert front.log2_fixed(0) == 0
    assert front.log2_fixed(1) == 0
    assert front.log2_fixed(2) == 256
    assert front.log2_fixed(3) == 256 + 150
    assert front.log2_fixed(1000) == 9 * 256 + 244 + 3
    assert front.log2_fixed(1023) == 9 * 256 + 250 + 6
    values = np.arange(1, 1024)
    assert np.all(np.abs(front.log2_fixed(values) - 256 * np.log2(values)) < 1.0)
    assert np.all(np.diff(front.log2_fixed(values)) >= 0)


def test_qdiv():
    assert front.qdiv(1, 4) == 8
    assert front.qdiv(-1, 4) == -8
    assert front.qdiv(1, -4) == -8
    assert front.qdiv(-1, -4) == 8
    assert front.qdiv(1, 3) == 11
    assert front.qdiv(1, 64) == 1
    assert front.qdiv(1, 65) == 0
    assert front.qdiv(3, 1) == 16
    assert front.qdiv(-3, 1) == -16
    assert front.qdiv(5, 0) == 0


def test_gaussian_offsets():
    assert front.gaussian_offset(100, 200, 100) == 0
    assert front.gaussian_offset(50, 200, 200) == 16
    assert front.gaussian_offset(200, 200, 50) == -16
    assert front.gaussian_offset(0, 0, 0) == 0

    # Exact samples of a Gaussian at 0.3 pixel
    samples = [round(900 * math.exp(-((offset - 0.3) ** 2) / (2 * 0.8**2))) for offset in (-1, 0, 1)]
    assert abs(front.gaussian_offset(*samples) - round(0.3 * 32)) <= 1


def test_centroid_offsets():
    assert front.centroid_offset(100, 200, 300) == 11
    assert front.centroid_offset(0, 400, 400) == 16
    assert front.centroid_offset(300, 200, 100) == -11


def test_float_estimator():
    sigma = 0.9
    cross = [
        [math.exp(-((a - 0.3) ** 2) / (2 * sigma**2)) * math.exp(-((b + 0.2) ** 2) / (2 * sigma**2)) * 500 for a, b in pairs]
        for pairs in [[(0, 0), (-1, 0), (1, 0), (0, -1), (0, 1)]]
    ]
    dx, dy = front.gaussian_fit_float(np.array(cross))
    assert abs(dx[0] - 0.3) < 1e-9 and abs(dy[0] + 0.2) < 1e-9


# Censored windows


def scalar_censor(row, ref, censor):
    """Row pass written loop by loop from the processing rules, to check the vectorised pass."""
    shift = int(math.log2(ref))
    beat_means = [sum(row[4 * group : 4 * group + 4]) >> 2 for group in range(4)]
    m0 = min(beat_means)
    darkest = beat_means.index(m0)
    dm0 = sum(abs(value - m0) for value in row[4 * darkest : 4 * darkest + 4]) >> 2
    accepted, deviation = [], []
    run = reprime = 0
    for j, value in enumerate(row):
        end = 4 * ((j >> 2) - 4) + 3
        if end < ref - 1:
            mean, mean_dev = m0, dm0
        else:
            mean = sum(accepted[end - ref + 1 : end + 1]) >> shift
            mean_dev = sum(deviation[end - ref + 1 : end + 1]) >> shift
        if reprime > 0:
            accepted.append(value)
            deviation.append(abs(value - mean))
            reprime -= 1
            run = 0
        elif value > regs.scale(mean, censor):
            accepted.append(mean)
            deviation.append(mean_dev)
            run += 1
            if run > 8:
                reprime = ref
                run = 0
        else:
            accepted.append(value)
            deviation.append(abs(value - mean))
            run = 0
    return accepted, deviation


def row_pass(row, ref=16, censor=0x0C):
    accepted, deviation = front.censor_pass(np.array([row], dtype=np.int64), ref, censor)
    return accepted[0].tolist(), deviation[0].tolist()


def test_prime_block():
    row = [10] * 64
    row[3] = 200
    accepted, deviation = row_pass(row)
    assert accepted[3] == 10 and deviation[3] == 0
    assert accepted[:3] == [10, 10, 10] and deviation[0] == 0
    sums = front.window_sums(np.array([accepted]), 16)[0]
    assert sums[15] == 16 * 10


def test_prime_lowest_darkest_beat():
    # Beats 1 and 3 share the smallest mean, and the deviation comes from beat 1
    row = [50] * 4 + [20, 24, 20, 24] + [40] * 4 + [22] * 4 + [22] * 48
    prime_mean, prime_dev = front.prime_block(np.array([row], dtype=np.int64))
    assert prime_mean.tolist() == [22] and prime_dev.tolist() == [2]


def test_prime_block_of_sixteen_at_ref8():
    # A spot across beats 0 and 1 leaves beat 3 (mean 300, deviation 3) as the darkest
    row = [300, 300, 350, 600, 600, 350, 300, 300] + [305] * 4 + [298, 302, 296, 304] + [300] * 48
    row[17] = 2000
    prime_mean, prime_dev = front.prime_block(np.array([row], dtype=np.int64))
    assert prime_mean.tolist() == [300] and prime_dev.tolist() == [3]

    # Cells up to 19 use the prime means, and cell 20 the window S(7) >> 3 = 387, D(7) >> 3 = 87
    accepted, deviation = row_pass(row, ref=8)
    assert accepted[3] == 600 and deviation[3] == 300
    assert accepted[17] == 300 and deviation[17] == 3
    assert accepted[18] == 300 and deviation[18] == 0
    assert accepted[20] == 300 and deviation[20] == 87


def test_prime_worked_example():
    # Particle cross at x = 2 of a flat row, reference 8 and guard 2
    row = [300] * 256
    row[1:4] = [394, 748, 394]
    colsum = np.array([row], dtype=np.int64)
    prime_mean, prime_dev = front.prime_block(colsum)
    assert prime_mean.tolist() == [300] and prime_dev.tolist() == [0]
    accepted, deviation = row_pass(row, ref=8)
    assert accepted[1:4] == [394, 748, 394] and deviation[1:4] == [94, 448, 94]
    assert deviation[5:13] == [0] * 8
    cfg = detect_cfg(ref16=0, guard=2, min_amp=24)
    passing = front.threshold_pass(colsum, colsum // 3, cfg)
    assert passing[0, 2]

    # The same cross further along passes with both halves flat
    row[129:132] = [394, 748, 394]
    colsum = np.array([row], dtype=np.int64)
    passing = front.threshold_pass(colsum, colsum // 3, cfg)
    assert passing[0, 2] and passing[0, 130]


CROSS_SHIFT = 128


def cross_rows(patterns, width=256):
    """Flat image of pixel value 100 with one row of crosses per pattern, each copied CROSS_SHIFT further along."""
    raw = np.full((4 * len(patterns) + 3, width), 100, dtype=np.int64)
    for index, columns in enumerate(patterns):
        y = 4 * index + 2
        for x in columns:
            for shift in (0, CROSS_SHIFT):
                raw[y, x + shift] = 360
                raw[y, x + shift - 1] = raw[y, x + shift + 1] = 194
                raw[y - 1, x + shift] = raw[y + 1, x + shift] = 194
    return raw


def missed_at_row_start(patterns, ref16, guard):
    """Crosses near the row start that are missed, and far copies that are missed."""
    raw = cross_rows(patterns)
    x, y, _, _, _ = front.detect(raw, None, detect_cfg(black=0, ref16=ref16, guard=guard, min_amp=24))
    found = set(zip(x.tolist(), y.tolist()))
    near, far = [], []
    for index, columns in enumerate(patterns):
        y = 4 * index + 2
        if any((column + CROSS_SHIFT, y) not in found for column in columns):
            far.append(columns)
        elif any((column, y) not in found for column in columns):
            near.append(columns)
    return near, far


def test_row_start_lone_crosses():
    # Find a lone cross at the row start wherever its copy further along is found
    for ref16 in (0, 1):
        for guard in range(4):
            near, far = missed_at_row_start([(column,) for column in range(1, 41)], ref16, guard)
            assert not far, f"ref16 {ref16} guard {guard}: far copies missed {far}"
            assert not near, f"ref16 {ref16} guard {guard}: row start crosses missed {near}"


def test_row_start_cross_pairs_ref16():
    # Pairs 5 to 8 pixels apart with the left cross in the first 40 columns
    patterns = [(column, column + spacing) for column in range(1, 41) for spacing in range(5, 9)]
    for guard in range(4):
        near, far = missed_at_row_start(patterns, 1, guard)
        assert not far, f"guard {guard}: far copies missed {far}"
        assert not near, f"guard {guard}: row start pairs missed {near}"


SPOT_SHIFT = 128


def render_spots(spots, width, offset=164):
    """Noise-free raw codes of Gaussian spots (x, y, amplitude, diameter), each pixel holding the
    integral of its spot over the pixel area as the scene generator renders it."""
    height = max(int(y) for _, y, _, _ in spots) + 6
    signal = np.zeros((height, width))
    edges = np.arange(max(width, height) + 1) - 0.5
    for x, y, amplitude, diameter in spots:
        sigma = diameter / 4
        erf_x = np.array([math.erf((edge - x) / (sigma * math.sqrt(2))) for edge in edges[: width + 1]])
        erf_y = np.array([math.erf((edge - y) / (sigma * math.sqrt(2))) for edge in edges[: height + 1]])
        signal += amplitude * (math.pi / 2) * sigma**2 * np.outer(np.diff(erf_y), np.diff(erf_x))
    return np.clip(np.rint(offset + signal), 0, 1023).astype(np.int64)


def test_row_start_spots_ref8():
    # Lone spots in the first 24 columns against copies SPOT_SHIFT further along, 8 rows apart.
    # Guard 0 is left out because the flank of the spot itself then sits in the only valid half.
    centres = [1.0 + 0.5 * step for step in range(47)]
    layout = [(centre, diameter) for diameter in (2.5, 3.0, 4.0) for centre in centres]
    spots = []
    for index, (centre, diameter) in enumerate(layout):
        y = 8 * index + 4
        spots += [(centre, y, 250, diameter), (centre + SPOT_SHIFT, y, 250, diameter)]
    raw = render_spots(spots, 256)
    missed = []
    for guard in (1, 2, 3):
        x, y, _, _, _ = front.detect(raw, None, detect_cfg(black=64, ref16=0, guard=guard))
        found = set(zip(x.tolist(), y.tolist()))
        far = sorted((row, column) for column, row in found if column >= SPOT_SHIFT)
        missed += [(guard, column - SPOT_SHIFT, row) for row, column in far if (column - SPOT_SHIFT, row) not in found]
        assert len(far) == len(layout), f"guard {guard}: {len(far)} of {len(layout)} far spots found"
    spot_of_row = {8 * index + 4: spot for index, spot in enumerate(layout)}
    detail = [(guard, spot_of_row[row]) for guard, _, row in missed]
    assert not missed, f"{len(missed)} row start spots missed (guard, (centre, diameter)): {detail}"


def test_row_start_particle():
    # Keep a particle near the row start as visible as one in mid row
    raw = np.full((5, 640), 100, dtype=np.int64)
    for column in (18, 600):
        raw[1:4, column - 1 : column + 2] = [[150, 200, 150], [200, 350, 200], [150, 200, 150]]
    x, y, _, _, _ = front.detect(raw, None, detect_cfg(black=0))
    found = set(zip(x.tolist(), y.tolist()))
    assert (18, 2) in found and (600, 2) in found


def test_lag_of_four_beats():
    # Cell 27 still uses m0 = 10, and cell 28 the window mean S(15) >> 4 = 13
    row = [10] * 64
    row[3] = 200
    row[8:16] = [16] * 8
    row[27] = 35
    row[28] = 35
    accepted, _ = row_pass(row)
    assert accepted[3] == 10
    assert accepted[27] == 10
    assert accepted[28] == 35


def test_reprime_after_nine_censored():
    row = [10] * 40 + [200] * 40
    accepted, _ = row_pass(row)
    assert accepted[40:49] == [10] * 9
    assert accepted[49:65] == [200] * 16
    assert accepted[65:68] == [45] * 3
    assert accepted[68] == 200


def test_no_reprime_after_eight_censored():
    row = [10] * 40 + [200] * 8 + [10] * 32
    accepted, _ = row_pass(row)
    assert accepted[40:48] == [10] * 8
    assert accepted[48:] == [10] * 32


def test_reference_window_of_eight():
    row = [10] * 64
    row[2] = 100
    accepted, deviation = row_pass(row, ref=8)
    assert accepted[2] == 10 and deviation[2] == 0
    assert accepted[20] == 10


def test_censor_pass_matches_scalar():
    rng = np.random.default_rng(17)
    rows = rng.integers(0, 200, size=(12, 96))
    rows[3, 40:70] += 900
    rows[5, :20] += 600
    for ref, censor in ((16, 0x0C), (8, 0x0C), (16, 0x04), (8, 0x1A)):
        accepted, deviation = front.censor_pass(rows, ref, censor)
        for index, row in enumerate(rows.tolist()):
            expected = scalar_censor(row, ref, censor)
            assert accepted[index].tolist() == expected[0]
            assert deviation[index].tolist() == expected[1]


# Threshold and local maximum


def scalar_threshold(row, pixels, cfg):
    ref = 16 if cfg["ref16"] else 8
    shift = int(math.log2(ref))
    guard = cfg["guard"]
    width = len(row)
    accepted, deviation = scalar_censor(row, ref, cfg["censor"])

    def window(values, end):
        return sum(values[end - ref + 1 : end + 1])

    result = []
    for x in range(width):
        halves = []
        if x + guard + ref <= width - 1:
            halves.append((window(accepted, x + guard + ref), window(deviation, x + guard + ref)))
        if x - guard - ref >= 0:
            halves.append((window(accepted, x - guard - 1), window(deviation, x - guard - 1)))
        if len(halves) == 1:
            background, mad = halves[0][0] >> shift, halves[0][1] >> shift
        else:
            (sum_lead, dev_lead), (sum_lag, dev_lag) = halves
            mean_lead, mean_lag = sum_lead >> shift, sum_lag >> shift
            if mean_lead > regs.scale(mean_lag, cfg["edge"]) or mean_lag > regs.scale(mean_lead, cfg["edge"]):
                if abs(row[x] - mean_lead) < abs(row[x] - mean_lag):
                    background, mad = mean_lead, dev_lead >> shift
                else:
                    background, mad = mean_lag, dev_lag >> shift
            else:
                background = (sum_lead + sum_lag) >> (shift + 1)
                mad = (dev_lead + dev_lag) >> (shift + 1)
        result.append(row[x] > background + regs.scale(mad, cfg["k"]) and pixels[x] >= cfg["min_amp"])
    return result


def test_threshold_matches_scalar():
    rng = np.random.default_rng(23)
    colsum = rng.integers(20, 60, size=(6, 128))
    colsum[1, 60:] += 400
    colsum[2, 30:38] += 300
    colsum[4, 50:53] += 700
    pixels = colsum // 3
    for changes in ({}, {"ref16": 0, "guard": 0}, {"guard": 3, "k": 0x0A, "edge": 0x0A}):
        cfg = detect_cfg(**changes)
        passing = front.threshold_pass(colsum, pixels, cfg)
        for index in range(colsum.shape[0]):
            assert passing[index].tolist() == scalar_threshold(colsum[index].tolist(), pixels[index].tolist(), cfg)


def test_edge_selects_nearer_half():
    colsum = np.array([[30] * 40 + [600] * 24], dtype=np.int64)
    pixels = colsum // 3
    passing = front.threshold_pass(colsum, pixels, detect_cfg())
    assert passing[0].tolist() == scalar_threshold(colsum[0].tolist(), pixels[0].tolist(), detect_cfg())
    assert not passing[0, 56:].any()


def image_with(points, width=64, height=32, black=64):
    raw = np.full((height, width), black, dtype=np.int64)
    for x, y, value in points:
        raw[y, x] = black + value
    return raw


def peaks_of(raw, below=None, **changes):
    x, y, cross, saturated, border = front.detect(raw, below, detect_cfg(k=0x78, **changes))
    return list(zip(x.tolist(), y.tolist()))


def test_plateau_tie_rule():
    assert peaks_of(image_with([(20, 10, 300), (21, 10, 300)])) == [(20, 10)]
    assert peaks_of(image_with([(30, 10, 300), (30, 11, 300)])) == [(30, 10)]
    assert peaks_of(image_with([(40, 10, 300), (41, 10, 300), (40, 11, 300), (41, 11, 300)])) == [(40, 10)]
    assert peaks_of(image_with([(50, 10, 300), (49, 11, 300)])) == [(50, 10)]
    assert peaks_of(image_with([(20, 20, 300), (21, 20, 301)])) == [(21, 20)]


def test_min_amp():
    raw = image_with([(20, 10, 23), (40, 10, 24)])
    assert peaks_of(raw) == [(40, 10)]


def test_saturation_and_border():
    raw = image_with([(0, 5, 300), (30, 12, 959), (63, 31, 200)])
    x, y, cross, saturated, border = front.detect(raw, None, detect_cfg(k=0x78))
    assert list(zip(x.tolist(), y.tolist())) == [(0, 5), (30, 12), (63, 31)]
    assert saturated.tolist() == [False, True, False]
    assert border.tolist() == [True, False, True]
    assert cross[0].tolist() == [300, 0, 0, 0, 0]


def test_fit_and_clamp():
    cross = np.array([[200, 0, 100, 0, 0], [200, 100, 0, 0, 50], [400, 100, 200, 300, 100]], dtype=np.int64)
    saturated = np.array([False, False, True])
    border = np.array([True, True, False])
    x = np.array([0, 63, 20])
    y = np.array([0, 31, 10])
    particles = front.fit_peaks(cross, saturated, border, x, y, 64, 32)
    assert particles[0].tolist() == [11, 0, 200, 0, 1]
    assert particles[1].tolist() == [63 * 32 - 11, 31 * 32, 200, 0, 1]
    assert particles[2].tolist() == [20 * 32 + 5, 10 * 32 - 8, 400, 1, 1]


def test_broken_frame_row_below():
    raw = image_with([(20, 9, 300)], height=10)
    below = np.full(64, 64, dtype=np.int64)
    below[20] = 64 + 200
    x, y, cross, saturated, border = front.detect(raw, below, detect_cfg(k=0x78))
    assert list(zip(x.tolist(), y.tolist())) == [(20, 9)]
    assert cross[0].tolist() == [300, 0, 0, 0, 200]
    particles = front.fit_peaks(cross, saturated, border, x, y, 64, 10)
    assert particles[0].tolist() == [640, 9 * 32, 300, 0, 1]


# Framing and commit


def frame_beats(width, height, value=64, tuser=True):
    beats = []
    word = value | value << 10 | value << 20 | value << 30
    for row in range(height):
        for beat in range(width // 4):
            beats.append([word, int(tuser and row == 0 and beat == 0), int(beat == width // 4 - 1)])
    return beats


def setup_writes(width, height, run=1, index=0):
    fields = dict(regs.RESET_FIELDS, width=width, height=height, run=run)
    return [(index, address, data) for address, data in regs.writes_for(fields)]


def run(beats, writes):
    stats = {}
    frames = front.run_front_end([tuple(beat) for beat in beats], writes, stats=stats)
    return frames, stats


def test_clean_frames_are_numbered():
    beats = frame_beats(64, 16) * 3
    frames, stats = run(beats, setup_writes(64, 16))
    assert [frame.number for frame in frames] == [0, 1, 2]
    assert stats["input_errors"] == 0
    assert all(frame.kept_rows == 16 and not frame.truncated for frame in frames)


def test_run_bit_and_commit_point():
    beats = frame_beats(64, 16) * 3
    writes = setup_writes(64, 16, run=0) + [(256, 0x04, 1)]
    frames, stats = run(beats, writes)
    assert [frame.first_beat for frame in frames] == [256, 512]
    writes = setup_writes(64, 16, run=0) + [(257, 0x04, 1)]
    frames, stats = run(beats, writes)
    assert [frame.first_beat for frame in frames] == [512]
    assert frames[0].number == 0


def test_short_line_breaks_frame():
    beats = frame_beats(64, 16)
    line = beats[5 * 16 : 6 * 16]
    del line[9:]
    line[-1][2] = 1
    beats = beats[: 5 * 16] + line + beats[6 * 16 :] + frame_beats(64, 16)
    frames, stats = run(beats, setup_writes(64, 16))
    assert [(frame.number, frame.kept_rows, frame.truncated) for frame in frames] == [(0, 5, True), (1, 16, False)]
    assert stats["input_errors"] == 2


def test_start_of_frame_inside_frame():
    first = frame_beats(64, 16)[: 3 * 16 + 4]
    beats = first + frame_beats(64, 16)
    frames, stats = run(beats, setup_writes(64, 16))
    assert [(frame.kept_rows, frame.truncated) for frame in frames] == [(3, True), (16, False)]
    assert stats["input_errors"] == 1


def test_frame_without_complete_row_takes_no_number():
    beats = frame_beats(64, 16)[:7] + frame_beats(64, 16)
    frames, stats = run(beats, setup_writes(64, 16))
    assert [(frame.number, frame.kept_rows) for frame in frames] == [(0, 16)]


def test_missing_start_and_extra_lines():
    beats = frame_beats(64, 16) + frame_beats(64, 16, tuser=False) + frame_beats(64, 16) + frame_beats(64, 2, tuser=False)
    beats += frame_beats(64, 16)
    frames, stats = run(beats, setup_writes(64, 16))
    assert [frame.number for frame in frames] == [0, 1, 2]
    assert stats["input_errors"] == 2


def test_stop_marks_previous_frame():
    beats = frame_beats(64, 16) * 5
    writes = setup_writes(64, 16) + [(2 * 256 + 10, 0x04, 0), (3 * 256 + 10, 0x04, 1)]
    frames, stats = run(beats, writes)
    assert [(frame.number, frame.run, frame.stop_after) for frame in frames] == [
        (0, 0, False),
        (1, 0, False),
        (2, 0, True),
        (3, 1, False),
    ]


def test_geometry_change_is_a_stop():
    beats = frame_beats(64, 16) * 2 + frame_beats(128, 16)
    writes = setup_writes(64, 16) + [(300, 0x08, (16 << 16) | 128)]
    frames, stats = run(beats, writes)
    assert [(frame.width, frame.run, frame.stop_after) for frame in frames] == [(64, 0, False), (64, 0, True), (128, 1, False)]


def main():
    tests = [(name, value) for name, value in sorted(globals().items()) if name.startswith("test_") and callable(value)]
    failed = 0
    for name, test in tests:
        try:
            test()
            print(f"PASS {name}", flush=True)
        except Exception as error:
            failed += 1
            print(f"FAIL {name}: {type(error).__name__} {error}", flush=True)
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
