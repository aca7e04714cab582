#!/usr/bin/env python3
# Fit precision, accuracy and curve_fit check

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure_case as mc  # noqa: E402
from apv_front_model import gaussian_fit_float  # noqa: E402

PRECISION_LIMIT = 1 / 32
PRECISION_SHARE = 99.9
ACCURACY_RMS = 0.05
TRUTH_RADIUS = 1.5
SCIPY_TOLERANCE = 1 / 16
WINDOW = 3


def point_records(case_dir):
    return [record for record in mc.records(case_dir) if record.rtype in (mc.rec.REC_TRK, mc.rec.REC_NEW)]


def peak_tables(frames):
    """Per frame number, the detected peak of every pixel that holds one."""
    return {frame["number"]: {(peak["x"], peak["y"]): peak for peak in frame["peaks"]} for frame in frames}


def peak_of(tables, record):
    """The detected peak under a record; a fit moves a position by at most half a pixel."""
    if record.frame not in tables:
        return None
    found = []
    for y in range(math.ceil((record.y - 16) / 32), (record.y + 16) // 32 + 1):
        for x in range(math.ceil((record.x - 16) / 32), (record.x + 16) // 32 + 1):
            peak = tables[record.frame].get((x, y))
            if peak is not None:
                found.append(peak)
    return found[0] if len(found) == 1 else None


def precision(build):
    tag = "measure-fit-precision"
    case_dir, ran, reason = mc.run(tag, "fit_precision", build)
    tables = peak_tables(mc.model_frames(case_dir))
    points = point_records(case_dir)
    mc.say(tag, f"{len(points)} TRK and NEW records to place on their peaks")
    if not points:
        raise mc.CannotRun("the RTL sent no TRK or NEW record")

    # Compare each unflagged record with the float64 estimate on its own cross
    measured = 0
    within = 0
    skipped = 0
    unplaced = []
    misses = []
    worst = (0.0, None)
    seen = set()
    for record in points:
        peak = peak_of(tables, record)
        if peak is None:
            unplaced.append(record)
            continue
        key = (record.frame, peak["x"], peak["y"])
        if key in seen:
            unplaced.append(record)
            continue
        seen.add(key)
        if peak["sat"] or peak["border"]:
            skipped += 1
            continue
        dx, dy = gaussian_fit_float(np.array(peak["cross"], dtype=float))
        error = max(abs(record.x / 32 - (peak["x"] + float(dx))), abs(record.y / 32 - (peak["y"] + float(dy))))
        measured += 1
        if error <= PRECISION_LIMIT and not record.flags & mc.rec.FLAG_FALLBACK:
            within += 1
        else:
            misses.append((error, record, peak))
        if error > worst[0]:
            worst = (error, record, peak)

    # Report
    for error, record, peak in sorted(misses, key=lambda item: -item[0])[:40]:
        mc.say(tag, f"  miss: frame {record.frame} peak ({peak['x']}, {peak['y']}) cross {peak['cross']} "
               f"record ({record.x / 32:.5f}, {record.y / 32:.5f}) error {error:.4f} px flags {record.flags}")
    if len(misses) > 40:
        mc.say(tag, f"  ... {len(misses) - 40} more misses")
    for record in unplaced[:20]:
        mc.say(tag, f"  record with no single peak: {mc.rec.format_record(record)}")
    covered = sorted({record.frame for record in points})
    silent = sum(len(tables.get(frame, ())) for frame in covered) - len(seen)
    mc.say(tag, f"{measured} unsaturated records off the border measured, {skipped} saturated or border "
           f"skipped, {len(unplaced)} not placed on a peak, {silent} peaks of frames {covered[0]} to "
           f"{covered[-1]} left no record")
    if measured == 0:
        raise mc.CannotRun("no record to measure")
    share = 100.0 * within / measured
    where = ""
    if worst[1] is not None:
        where = f" (frame {worst[1].frame}, peak at {worst[2]['x']}, {worst[2]['y']})"
    figure = (f"{share:.3f}% of {measured} fits within 1/32 pixel of the float64 estimator "
              f"({measured - within} outside), worst error {worst[0]:.4f} pixel{where}, target {PRECISION_SHARE}%")
    if not ran:
        mc.say(tag, f"partial figure, not a result: {figure}")
        return mc.verdict(tag, f"simulation failed ({reason})", False, False)
    passed = share >= PRECISION_SHARE and not unplaced
    if unplaced:
        figure += f", {len(unplaced)} records not placed on a single peak"
    return mc.verdict(tag, figure, passed, True)


def truth_frames(case_dir):
    truth = np.load(case_dir / "truth.npz")
    frames = {}
    for frame in np.unique(truth["frame"]):
        chosen = truth["frame"] == frame
        frames[int(frame)] = (truth["x"][chosen], truth["y"][chosen])
    return frames


def accuracy(build):
    tag = "measure-fit-accuracy"
    case_dir, ran, reason = mc.run(tag, "fit_accuracy", build)
    truth = truth_frames(case_dir)
    points = point_records(case_dir)
    mc.say(tag, f"{len(points)} TRK and NEW records to match with the truth")

    # Nearest truth particle of every unflagged record
    errors = []
    unmatched = []
    flagged = 0
    for record in points:
        if record.flags & mc.rec.FLAG_FALLBACK:
            flagged += 1
            continue
        x, y = truth.get(record.frame, (np.zeros(0), np.zeros(0)))
        distance = np.hypot(x - record.x / 32, y - record.y / 32)
        if len(distance) == 0 or distance.min() > TRUTH_RADIUS:
            unmatched.append(record)
            continue
        nearest = int(distance.argmin())
        errors.append((record.x / 32 - x[nearest], record.y / 32 - y[nearest]))

    # Report
    for record in unmatched[:20]:
        mc.say(tag, f"  no truth particle within {TRUTH_RADIUS} pixel: {mc.rec.format_record(record)}")
    mc.say(tag, f"{len(errors)} records matched, {flagged} fallback records skipped, {len(unmatched)} unmatched")
    if not errors:
        raise mc.CannotRun("no record matched the truth")
    errors = np.array(errors)
    radial = np.hypot(errors[:, 0], errors[:, 1])
    rms = float(np.sqrt(np.mean(radial**2)))
    figure = (f"RMS error {rms:.4f} pixel over {len(errors)} particles (x {np.sqrt(np.mean(errors[:, 0] ** 2)):.4f}, "
              f"y {np.sqrt(np.mean(errors[:, 1] ** 2)):.4f}, worst {radial.max():.4f}), target under {ACCURACY_RMS}")
    if not ran:
        mc.say(tag, f"partial figure, not a result: {figure}")
        return mc.verdict(tag, f"simulation failed ({reason})", False, False)
    if unmatched:
        figure += f", {len(unmatched)} records match no particle"
    return mc.verdict(tag, figure, rms < ACCURACY_RMS and not unmatched, True)


def frame_images(case_dir, black):
    """Black-subtracted pixels of every sensor frame."""
    truth = np.load(case_dir / "truth.npz")
    words = np.loadtxt(case_dir / "beats.txt", dtype=str, usecols=0)
    data = np.array([int(word, 16) for word in words], dtype=np.uint64)
    lanes = (data[:, None] >> (np.arange(4, dtype=np.uint64) * np.uint64(10))[None, :]) & np.uint64(1023)
    images = []
    for start, width, height in zip(truth["frame_start"], truth["width"], truth["height"]):
        beats = int(width) // 4 * int(height)
        raw = lanes[int(start) : int(start) + beats].astype(np.int64).reshape(int(height), int(width))
        images.append(np.maximum(raw - black, 0).astype(float))
    return images


def spot(coords, amplitude, x0, y0, sigma, background):
    # Integrate the spot over each pixel, as a camera does
    from scipy.special import erf

    x, y = coords
    scale = sigma * math.sqrt(2)
    wx = erf((x + 0.5 - x0) / scale) - erf((x - 0.5 - x0) / scale)
    wy = erf((y + 0.5 - y0) / scale) - erf((y - 0.5 - y0) / scale)
    return amplitude * wx * wy + background


def scipy_check(build):
    tag = "measure-fit-scipy"
    try:
        from scipy.optimize import curve_fit
    except ImportError:
        raise mc.CannotRun("SciPy is not installed (python3 -m pip install scipy)") from None
    case_dir, ran, reason = mc.run(tag, "fit_accuracy", build)
    frames = mc.model_frames(case_dir)
    images = frame_images(case_dir, int(frames[0]["black"]))
    points = point_records(case_dir)
    mc.say(tag, f"{len(points)} TRK and NEW records, curve_fit on {2 * WINDOW + 1}x{2 * WINDOW + 1} pixels each")

    # Fit a pixel-integrated Gaussian around every unflagged record
    differences = []
    failures = []
    outside = []
    for number, record in enumerate(points):
        if record.flags & mc.rec.FLAG_FALLBACK:
            continue
        image = images[record.frame]
        cx = int(round(record.x / 32))
        cy = int(round(record.y / 32))
        if not (WINDOW <= cx < image.shape[1] - WINDOW and WINDOW <= cy < image.shape[0] - WINDOW):
            continue
        patch = image[cy - WINDOW : cy + WINDOW + 1, cx - WINDOW : cx + WINDOW + 1]
        grid_y, grid_x = np.mgrid[-WINDOW : WINDOW + 1, -WINDOW : WINDOW + 1]
        coords = np.vstack([(grid_x + cx).ravel(), (grid_y + cy).ravel()])
        start = (patch.max(), float(cx), float(cy), 0.8, 0.0)
        try:
            values, _ = curve_fit(spot, coords, patch.ravel(), p0=start, maxfev=4000)
        except RuntimeError as error:
            failures.append((record, str(error)))
            continue
        difference = (record.x / 32 - values[1], record.y / 32 - values[2])
        differences.append(difference)
        if max(abs(difference[0]), abs(difference[1])) > SCIPY_TOLERANCE:
            outside.append((record, values, difference))
        if number % 5000 == 0:
            mc.say(tag, f"  {number} of {len(points)} records fitted")

    # Report
    for record, values, difference in outside[:40]:
        mc.say(tag, f"  outside: {mc.rec.format_record(record)} curve_fit ({values[1]:.4f}, {values[2]:.4f}) "
               f"sigma {values[3]:.3f} difference ({difference[0]:+.4f}, {difference[1]:+.4f})")
    for record, error in failures[:10]:
        mc.say(tag, f"  curve_fit did not converge: {mc.rec.format_record(record)}: {error}")
    if not differences:
        raise mc.CannotRun("no record could be fitted")
    differences = np.array(differences)
    worst = float(np.abs(differences).max())
    rms = float(np.sqrt(np.mean(differences**2)))
    figure = (f"{len(differences) - len(outside)} of {len(differences)} records within {SCIPY_TOLERANCE} pixel "
              f"per axis of curve_fit, worst {worst:.4f}, RMS per axis {rms:.4f}, {len(failures)} fits failed")
    if not ran:
        mc.say(tag, f"partial figure, not a result: {figure}")
        return mc.verdict(tag, f"simulation failed ({reason})", False, False)
    return mc.verdict(tag, figure, not outside and not failures, True)


def main():
    parser = argparse.ArgumentParser(description="Measure the fitter on the RTL's records.")
    parser.add_argument("measure", choices=("precision", "accuracy", "scipy"))
    parser.add_argument("--build", default=mc.environment_build())
    args = parser.parse_args()
    body = {"precision": precision, "accuracy": accuracy, "scipy": scipy_check}[args.measure]
    mc.main_wrapper(f"measure-fit-{args.measure}", lambda: body(args.build))


if __name__ == "__main__":
    main()
