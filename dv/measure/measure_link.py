#!/usr/bin/env python3
# Link correctness on a vortex

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure_case as mc  # noqa: E402
import link_metrics  # noqa: E402

sys.path.insert(0, str(mc.ROOT / "dv" / "scene"))
import apv_scene  # noqa: E402

TARGET_PERCENT = 99.0
TRUTH_RADIUS = 1.5
OUTSIDE_MARGIN = 4.0


def scene_truth(case_dir, name):
    """Every particle of the scene, including those centred just outside the frame."""
    # Rebuild the population from the case file, because truth.npz leaves out the particles centred
    # just outside the frame although their spots light the border rows and are detected.
    case = apv_scene.load_case(mc.CASES_DIR / f"{name}.yaml")
    registers = case.get("registers", {})
    width, height = int(registers["width"]), int(registers["height"])
    scene = apv_scene.Scene(case, width, height)
    saved = np.load(case_dir / "truth.npz")
    truth = object.__new__(link_metrics.TruthFrames)
    truth.frames = {}
    for frame in range(scene.frames):
        if frame:
            scene.step()
        x, y, ident = scene.population.x, scene.population.y, scene.population.ident

        # Check the rebuilt particles against the written truth
        inside = (x >= -0.5) & (x < width - 0.5) & (y >= -0.5) & (y < height - 0.5)
        chosen = saved["frame"] == frame
        if not (np.array_equal(ident[inside], saved["id"][chosen]) and np.allclose(x[inside], saved["x"][chosen])):
            raise mc.CannotRun(f"the rebuilt scene differs from truth.npz in frame {frame}")

        # Keep the particles whose spots can reach the frame
        near = (
            (x >= -0.5 - OUTSIDE_MARGIN)
            & (x < width - 0.5 + OUTSIDE_MARGIN)
            & (y >= -0.5 - OUTSIDE_MARGIN)
            & (y < height - 0.5 + OUTSIDE_MARGIN)
        )
        cells = {}
        for index, (px, py) in enumerate(zip(x[near].tolist(), y[near].tolist())):
            cells.setdefault((math.floor(px / link_metrics.CELL), math.floor(py / link_metrics.CELL)), []).append(index)
        truth.frames[frame] = (x[near].copy(), y[near].copy(), ident[near].copy(), cells)
    truth.width, truth.height = width, height
    return truth


def unnamed_points(truth, records):
    """Count the linked points that name no particle, and those of them near the frame edge."""
    previous = {}
    edge = 0
    unnamed = 0
    for beat0, beat1 in records:
        record = mc.rec.decode(beat0, beat1)
        if record.rtype not in (mc.rec.REC_TRK, mc.rec.REC_NEW):
            continue
        point = (record.x / 32, record.y / 32)
        ident, _ = truth.identify(record.frame, *point, TRUTH_RADIUS)
        if record.rtype == mc.rec.REC_TRK and record.track_id in previous:
            for name, (x, y) in (previous[record.track_id], (ident, point)):
                if name is None:
                    unnamed += 1
                    edge += min(x, truth.width - 1 - x, y, truth.height - 1 - y) <= TRUTH_RADIUS
        previous[record.track_id] = (ident, point)
    return edge, unnamed


def correctness(case, build, information):
    tag = "measure-link" + ("-20" if information else "")
    case_dir, ran, reason = mc.run(tag, case, build)

    # Count against truth.npz alone, which leaves out particles centred outside the frame
    records = mc.rec.read_records(case_dir / "actual.txt")
    inside, _ = link_metrics.measure(link_metrics.TruthFrames(case_dir / "truth.npz"), records, TRUTH_RADIUS,
                                     report=lambda text: None)
    mc.say(tag, f"against truth.npz alone: {inside['percent']:.3f}% of {inside['links']} links correct, "
           f"{inside['unmatched']} with a point that is no particle centred inside the frame")

    # Name the particle of every point and follow each track
    truth = scene_truth(case_dir, case)
    mc.say(tag, f"{len(records)} records, {len(truth.frames)} frames of particles up to {OUTSIDE_MARGIN} pixels "
           f"outside the frame; every wrong link follows")
    counts, wrong = link_metrics.measure(truth, records, TRUTH_RADIUS, report=lambda text: mc.say(tag, "  " + text))
    mc.say(tag, f"{counts['links']} links, {counts['correct']} correct, {counts['wrong']} wrong, "
           f"{counts['unmatched']} with a point that is no truth particle within {TRUTH_RADIUS} pixel, "
           f"{counts['gap_links']} across a gap ({counts['gap_correct']} correct)")
    if counts["links"] == 0:
        raise mc.CannotRun("no link in the records")
    edge, unnamed = unnamed_points(truth, records)
    mc.say(tag, f"{unnamed} linked points name no particle, {edge} of them within {TRUTH_RADIUS} pixel of the "
           f"frame edge")

    # Judge
    figure = f"{counts['percent']:.3f}% of {counts['links']} links correct ({counts['wrong']} wrong)"
    if information:
        figure += ", for information"
    else:
        figure += f", target at least {TARGET_PERCENT}%"
    if not ran:
        mc.say(tag, f"partial figure, not a result: {figure}")
        return mc.verdict(tag, f"simulation failed ({reason})", False, False)
    if information:
        mc.say(tag, f"MEASURED, {figure}")
        return 0
    return mc.verdict(tag, figure, counts["percent"] >= TARGET_PERCENT, True)


def main():
    parser = argparse.ArgumentParser(description="Measure link correctness on the RTL's records.")
    parser.add_argument("case", help="case name in dv/tests/cases/measure")
    parser.add_argument("--information", action="store_true", help="report the figure without a target")
    parser.add_argument("--build", default=mc.environment_build())
    args = parser.parse_args()
    tag = "measure-link" + ("-20" if args.information else "")
    mc.main_wrapper(tag, lambda: correctness(args.case, args.build, args.information))


if __name__ == "__main__":
    main()
