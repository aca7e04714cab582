#!/usr/bin/env python3
# Arua-PTV front-end model

import argparse
import json
import math
import os
import warnings
from dataclasses import dataclass, field

import numpy as np

from apv_regs_model import RegisterFile, scale

FRAME_MASK = (1 << 24) - 1
CENSOR_LAG_BEATS = 4
REPRIME_RUN = 8
PRIME_CELLS = 16
PEAK_FIFO_PEAKS = 640
FIT_CYCLES_WORST = 16

LOG2_TABLE = np.array([math.floor(256 * math.log2(1 + i / 32) + 0.5) for i in range(33)], dtype=np.int64)


@dataclass
class FrameResult:
    number: int
    width: int
    height: int
    kept_rows: int
    truncated: bool
    link: dict
    fifo_drops: int
    cap_drops: int
    peaks: list
    particles: np.ndarray
    black: int = 0
    detect: dict = field(default_factory=dict)
    run: int = 0
    stop_after: bool = False
    first_beat: int = 0
    last_beat: int = 0
    fifo_occupancy: int = 0


# Fit arithmetic


def log2_fixed(value):
    """L(v) in 1/256 units, for an int or an int array."""
    u = np.maximum(np.asarray(value, dtype=np.int64), 1)
    n = np.zeros_like(u)
    for bit in range(1, 10):
        n = np.where(u >= (1 << bit), bit, n)
    t = (u << (9 - n)) - 512
    i = t >> 4
    f = t & 15
    result = 256 * n + LOG2_TABLE[i] + (((LOG2_TABLE[i + 1] - LOG2_TABLE[i]) * f + 8) >> 4)
    return int(result) if np.ndim(result) == 0 else result


def qdiv(numerator, denominator):
    """Signed quotient in 1/32 units, rounded from 1/128 and clamped to +-16."""
    numerator = np.asarray(numerator, dtype=np.int64)
    denominator = np.asarray(denominator, dtype=np.int64)
    safe = np.where(denominator == 0, 1, np.abs(denominator))
    q = (np.abs(numerator) * 128) // safe
    d = (q + 2) >> 2
    negative = (numerator < 0) != (denominator < 0)
    d = np.clip(np.where(negative, -d, d), -16, 16)
    result = np.where(denominator == 0, 0, d)
    return int(result) if np.ndim(result) == 0 else result


def gaussian_offset(left, centre, right):
    a = log2_fixed(left)
    b = log2_fixed(centre)
    c = log2_fixed(right)
    return qdiv(np.asarray(a) - c, 2 * (np.asarray(a) - 2 * np.asarray(b) + c))


def centroid_offset(left, centre, right):
    left = np.asarray(left, dtype=np.int64)
    return qdiv(right - left, left + centre + right)


def gaussian_fit_float(cross):
    """Float64 three-point Gaussian estimate (dx, dy) in pixels from (centre, left, right, up, down) rows."""
    cross = np.maximum(np.asarray(cross, dtype=np.float64), 1.0)
    logs = np.log(cross)
    centre, left, right, up, down = (logs[..., index] for index in range(5))

    def offset(a, b, c):
        denominator = 2 * (a - 2 * b + c)
        with np.errstate(divide="ignore", invalid="ignore"):
            return np.where(denominator == 0, 0.0, (a - c) / np.where(denominator == 0, 1.0, denominator))

    return offset(left, centre, right), offset(up, centre, down)


def float_positions(frame):
    """Float64 Gaussian positions of the stored peaks of a FrameResult, and a mask of the unflagged ones."""
    stored = frame.peaks[: len(frame.particles)]
    if not stored:
        return np.zeros(0), np.zeros(0), np.zeros(0, dtype=bool)
    cross = np.array([peak["cross"] for peak in stored], dtype=np.float64)
    dx, dy = gaussian_fit_float(cross)
    x = np.array([peak["x"] for peak in stored]) + dx
    y = np.array([peak["y"] for peak in stored]) + dy
    plain = np.array([not (peak["sat"] or peak["border"]) for peak in stored])
    return x, y, plain


def fit_peaks(cross, saturated, border, x, y, width, height):
    """Fitted particles as an (n, 5) array of X, Y, amp, sat, fallback."""
    centre, left, right, up, down = (cross[:, index] for index in range(5))
    fallback = saturated | border
    dx = np.where(fallback, centroid_offset(left, centre, right), gaussian_offset(left, centre, right))
    dy = np.where(fallback, centroid_offset(up, centre, down), gaussian_offset(up, centre, down))
    fx = np.clip(32 * x + dx, 0, 32 * (width - 1))
    fy = np.clip(32 * y + dy, 0, 32 * (height - 1))
    return np.stack([fx, fy, centre, saturated.astype(np.int64), fallback.astype(np.int64)], axis=1).astype(np.int64)


# Detection


def prime_block(colsum):
    """Prime means (m0, dm0) of every row, from the darkest beat of its first 16 cells."""
    groups = colsum[:, :PRIME_CELLS].reshape(colsum.shape[0], PRIME_CELLS // 4, 4)
    beat_means = groups.sum(axis=2) >> 2
    darkest = np.argmin(beat_means, axis=1)
    prime_mean = beat_means[np.arange(colsum.shape[0]), darkest]
    chosen = groups[np.arange(colsum.shape[0]), darkest]
    prime_dev = np.abs(chosen - prime_mean[:, None]).sum(axis=1) >> 2
    return prime_mean, prime_dev


def censor_pass(colsum, ref, censor):
    """Accepted values a and deviations d of every cell, rows processed side by side."""
    rows, width = colsum.shape
    shift = ref.bit_length() - 1
    accepted = np.zeros((rows, width + 1), dtype=np.int64)
    deviation = np.zeros((rows, width + 1), dtype=np.int64)
    prime_mean, prime_dev = prime_block(colsum)
    run = np.zeros(rows, dtype=np.int64)
    reprime = np.zeros(rows, dtype=np.int64)

    # Keep prefix sums so that S(e) and D(e) are differences of two columns
    for j in range(width):
        reference_end = 4 * ((j >> 2) - CENSOR_LAG_BEATS) + 3
        if reference_end < ref - 1:
            mean, mean_dev = prime_mean, prime_dev
        else:
            mean = (accepted[:, reference_end + 1] - accepted[:, reference_end + 1 - ref]) >> shift
            mean_dev = (deviation[:, reference_end + 1] - deviation[:, reference_end + 1 - ref]) >> shift
        cell = colsum[:, j]
        repriming = reprime > 0
        censored = ~repriming & (cell > scale(mean, censor))
        value = np.where(censored, mean, cell)
        spread = np.where(censored, mean_dev, np.abs(cell - mean))
        reprime = np.where(repriming, reprime - 1, reprime)
        run = np.where(censored, run + 1, 0)
        restart = censored & (run > REPRIME_RUN)
        reprime = np.where(restart, ref, reprime)
        run = np.where(restart, 0, run)
        accepted[:, j + 1] = accepted[:, j] + value
        deviation[:, j + 1] = deviation[:, j] + spread

    return np.diff(accepted, axis=1), np.diff(deviation, axis=1)


def window_sums(values, ref):
    """S(j) over the last ref cells, zero where j < ref - 1."""
    rows, width = values.shape
    prefix = np.zeros((rows, width + 1), dtype=np.int64)
    prefix[:, 1:] = np.cumsum(values, axis=1)
    sums = np.zeros((rows, width), dtype=np.int64)
    sums[:, ref - 1 :] = prefix[:, ref:] - prefix[:, : width + 1 - ref]
    return sums


def threshold_pass(colsum, pixels, cfg):
    rows, width = colsum.shape
    ref = 16 if cfg["ref16"] else 8
    shift = ref.bit_length() - 1
    guard = cfg["guard"]
    accepted, deviation = censor_pass(colsum, ref, cfg["censor"])
    sums = window_sums(accepted, ref)
    devs = window_sums(deviation, ref)
    x = np.arange(width)

    # Pick the halves of every test cell
    lead_valid = x + guard + ref <= width - 1
    lag_valid = x - guard - ref >= 0
    lead_index = np.minimum(x + guard + ref, width - 1)
    lag_index = np.maximum(x - guard - 1, 0)
    sum_lead, dev_lead = sums[:, lead_index], devs[:, lead_index]
    sum_lag, dev_lag = sums[:, lag_index], devs[:, lag_index]
    mean_lead = sum_lead >> shift
    mean_lag = sum_lag >> shift

    # Select by edge, or average
    edge = (mean_lead > scale(mean_lag, cfg["edge"])) | (mean_lag > scale(mean_lead, cfg["edge"]))
    lead_nearer = np.abs(colsum - mean_lead) < np.abs(colsum - mean_lag)
    use_lead = edge & lead_nearer
    use_lag = edge & ~lead_nearer
    background = np.where(use_lead, mean_lead, np.where(use_lag, mean_lag, (sum_lead + sum_lag) >> (shift + 1)))
    mad = np.where(
        use_lead, dev_lead >> shift, np.where(use_lag, dev_lag >> shift, (dev_lead + dev_lag) >> (shift + 1))
    )
    only_lead = lead_valid & ~lag_valid
    only_lag = lag_valid & ~lead_valid
    background = np.where(only_lead, mean_lead, np.where(only_lag, mean_lag, background))
    mad = np.where(only_lead, dev_lead >> shift, np.where(only_lag, dev_lag >> shift, mad))

    return (colsum > background + scale(mad, cfg["k"])) & (pixels >= cfg["min_amp"])


def detect(raw, below, cfg):
    """Peaks of one frame in raster order; below is the raw row under the last kept row, or None."""
    rows, width = raw.shape
    height = cfg.get("height", rows)
    black = cfg["black"]
    padded = np.zeros((rows + 2, width + 2), dtype=np.int64)
    padded[1 : rows + 1, 1 : width + 1] = np.maximum(raw - black, 0)
    if below is not None:
        padded[rows + 1, 1 : width + 1] = np.maximum(below - black, 0)
    pixels = padded[1 : rows + 1, 1 : width + 1]
    colsum = padded[0:rows, 1 : width + 1] + pixels + padded[2 : rows + 2, 1 : width + 1]
    passing = threshold_pass(colsum, pixels, cfg)

    # Earlier neighbours strictly lower, later ones not higher
    def neighbour(dy, dx):
        return padded[1 + dy : rows + 1 + dy, 1 + dx : width + 1 + dx]

    peak = passing.copy()
    for dy, dx in ((-1, -1), (-1, 0), (-1, 1), (0, -1)):
        peak &= pixels > neighbour(dy, dx)
    for dy, dx in ((0, 1), (1, -1), (1, 0), (1, 1)):
        peak &= pixels >= neighbour(dy, dx)

    y, x = np.nonzero(peak)
    cross = np.stack(
        [neighbour(0, 0)[y, x], neighbour(0, -1)[y, x], neighbour(0, 1)[y, x], neighbour(-1, 0)[y, x], neighbour(1, 0)[y, x]],
        axis=1,
    ).astype(np.int64)
    saturated = raw[y, x] == 1023
    border = (x == 0) | (x == width - 1) | (y == 0) | (y == height - 1)
    return x.astype(np.int64), y.astype(np.int64), cross, saturated, border


def fifo_occupancy(y, x, width):
    """Worst peak FIFO fill with one beat a cycle and a 16-cycle fit, for spotting timing-dependent drops."""
    if len(x) == 0:
        return 0
    arrival = y * (width // 4) + (x >> 2)
    finish = 0
    worst = 0
    leave = np.zeros(len(arrival), dtype=np.int64)
    for index, time in enumerate(arrival.tolist()):
        finish = max(finish, time) + FIT_CYCLES_WORST
        leave[index] = finish
    start = np.searchsorted(leave, arrival, side="right")
    worst = int((np.arange(len(arrival)) - start).max()) if len(arrival) else 0
    return worst


# Framing and commit


class OpenFrame:
    def __init__(self, cfg, first_beat):
        self.cfg = cfg
        self.first_beat = first_beat
        self.words = []
        self.line = 0
        self.beat = 0


def unpack(words, width):
    data = np.asarray(words, dtype=np.uint64).reshape(-1, 1)
    lanes = (data >> (np.arange(4, dtype=np.uint64) * np.uint64(10))[None, :]) & np.uint64(1023)
    return lanes.astype(np.int64).reshape(-1, width)


def process_frame(frame, broken, number, last_beat, max_particles):
    cfg = frame.cfg
    width = cfg["width"]
    beats_per_line = width // 4
    rows = frame.line
    raw = unpack(frame.words[: rows * beats_per_line], width)
    below = None
    if broken:
        partial = frame.words[rows * beats_per_line :]
        below = np.zeros(width, dtype=np.int64)
        if partial:
            below[: 4 * len(partial)] = unpack(partial, 4 * len(partial))[0]
    x, y, cross, saturated, border = detect(raw, below, cfg)

    kept = min(len(x), max_particles)
    particles = fit_peaks(cross[:kept], saturated[:kept], border[:kept], x[:kept], y[:kept], width, cfg["height"])
    peaks = [
        {
            "x": int(x[index]),
            "y": int(y[index]),
            "cross": [int(value) for value in cross[index]],
            "sat": bool(saturated[index]),
            "border": bool(border[index]),
        }
        for index in range(len(x))
    ]
    return FrameResult(
        number=number,
        width=width,
        height=cfg["height"],
        kept_rows=rows,
        truncated=broken,
        link={name: cfg[name] for name in ("r1", "r2", "rb", "max_cand", "gap")},
        fifo_drops=0,
        cap_drops=len(x) - kept,
        peaks=peaks,
        particles=particles.reshape(-1, 5),
        black=cfg["black"],
        detect={name: cfg[name] for name in ("ref16", "guard", "censor", "edge", "k", "min_amp")},
        first_beat=frame.first_beat,
        last_beat=last_beat,
        fifo_occupancy=fifo_occupancy(y, x, width),
    )


GEOM_FIELDS = ("width", "height")


def run_front_end(beats, reg_writes, max_particles=8192, max_width=1280, max_height=1024, stats=None):
    """Frames that were processed, in order; stats (a dict) receives the input error count."""
    registers = RegisterFile(max_width, max_height)
    writes = sorted(reg_writes, key=lambda write: write[0])
    write_index = 0
    results = []
    active = registers.commit()
    active["run"] = 0
    current = None
    stray_armed = True
    input_errors = 0
    ignored_frames = 0
    dropped_frames = 0
    number = 0
    epoch = 0
    epoch_has_frame = False

    def close(frame, broken, last_beat):
        nonlocal number, ignored_frames, dropped_frames, epoch_has_frame
        if not frame.cfg["run"]:
            ignored_frames += 1
            return
        if frame.line == 0:
            dropped_frames += 1
            return
        result = process_frame(frame, broken, number, last_beat, max_particles)
        result.run = epoch
        if result.fifo_occupancy >= PEAK_FIFO_PEAKS - 32:
            warnings.warn(
                f"frame {result.number}: peak FIFO may fill ({result.fifo_occupancy} entries at one beat a cycle), "
                "so its records may depend on timing"
            )
        results.append(result)
        epoch_has_frame = True
        number = (number + 1) & FRAME_MASK

    for index, (tdata, tuser, tlast) in enumerate(beats):
        while write_index < len(writes) and writes[write_index][0] <= index:
            registers.write(writes[write_index][1], writes[write_index][2])
            write_index += 1

        # Start of frame breaks an open frame, then commits
        if tuser:
            if current is not None:
                input_errors += 1
                close(current, True, index - 1)
            previous = active
            active = registers.commit()
            stopping = previous["run"] and (
                not active["run"] or any(previous[name] != active[name] for name in GEOM_FIELDS)
            )
            if stopping:
                if epoch_has_frame:
                    results[-1].stop_after = True
                epoch += 1
                epoch_has_frame = False
            current = OpenFrame(active, index)
            if not active["run"]:
                # Discard a frame taken with run 0 unchecked, up to the next start of frame
                ignored_frames += 1
                current = None
                stray_armed = False
                continue
        elif current is None:
            if stray_armed:
                input_errors += 1
                stray_armed = False
            continue

        # Check the line length at this beat
        frame = current
        last_of_line = frame.beat == frame.cfg["width"] // 4 - 1
        if bool(tlast) != last_of_line:
            input_errors += 1
            close(frame, True, index - 1)
            current = None
            stray_armed = True
            continue
        frame.words.append(tdata)
        frame.beat += 1
        if last_of_line:
            frame.line += 1
            frame.beat = 0
            if frame.line == frame.cfg["height"]:
                close(frame, False, index)
                current = None
                stray_armed = True

    if stats is not None:
        stats.update(
            input_errors=input_errors,
            ignored_frames=ignored_frames,
            dropped_frames=dropped_frames,
            open_at_end=current is not None,
            final_shadow=dict(registers.shadow),
        )
    return results


# Case folder input


def read_beats(path):
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle):
            parts = line.split()
            if len(parts) != 3:
                raise ValueError(f"{path}:{number + 1}: expected three fields, got {line!r}")
            beats.append((int(parts[0], 16), int(parts[1]), int(parts[2])))
    return beats


def read_writes(path):
    writes = []
    with open(path) as handle:
        for number, line in enumerate(handle):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != 3:
                raise ValueError(f"{path}:{number + 1}: expected three fields, got {line!r}")
            writes.append((int(parts[0]), int(parts[1], 16), int(parts[2], 16)))
    return writes


def summary(frames, stats):
    return {
        "frames": [
            {
                "number": frame.number,
                "width": frame.width,
                "height": frame.height,
                "kept_rows": frame.kept_rows,
                "truncated": frame.truncated,
                "run": frame.run,
                "stop_after": frame.stop_after,
                "beats": [frame.first_beat, frame.last_beat],
                "peaks": len(frame.peaks),
                "stored": int(len(frame.particles)),
                "fifo_drops": frame.fifo_drops,
                "cap_drops": frame.cap_drops,
                "fifo_occupancy_estimate": frame.fifo_occupancy,
                "link": frame.link,
                "particles": frame.particles.tolist(),
            }
            for frame in frames
        ],
        "input_errors": stats["input_errors"],
        "ignored_frames": stats["ignored_frames"],
        "dropped_frames": stats["dropped_frames"],
        "fifo_model": "no peak FIFO drops are modelled",
    }


def main():
    parser = argparse.ArgumentParser(description="Run the front-end model on a case folder.")
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--out", help="JSON summary (default <case-dir>/front.json)")
    args = parser.parse_args()
    beats = read_beats(os.path.join(args.case_dir, "beats.txt"))
    writes = read_writes(os.path.join(args.case_dir, "regs.txt"))
    print(f"apv_front_model: {len(beats)} beats, {len(writes)} register writes", flush=True)
    stats = {}
    frames = run_front_end(beats, writes, stats=stats)
    for frame in frames:
        print(
            f"apv_front_model: frame {frame.number} {frame.width}x{frame.kept_rows} peaks {len(frame.peaks)} "
            f"stored {len(frame.particles)} cap drops {frame.cap_drops}"
            + (" truncated" if frame.truncated else "")
            + (" stop after" if frame.stop_after else ""),
            flush=True,
        )
    print(f"apv_front_model: {stats['input_errors']} input errors", flush=True)
    with open(args.out or os.path.join(args.case_dir, "front.json"), "w") as handle:
        json.dump(summary(frames, stats), handle)


if __name__ == "__main__":
    main()
