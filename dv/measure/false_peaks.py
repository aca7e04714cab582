#!/usr/bin/env python3
# False peaks at a wall and a glare band

import argparse
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
CASES_DIR = ROOT / "dv" / "tests" / "cases"
SCENE = ROOT / "dv" / "scene" / "apv_scene.py"

sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "scene"))

from apv_front_model import run_front_end  # noqa: E402
from apv_model import read_beats, read_reg_writes  # noqa: E402
import apv_scene  # noqa: E402

LIT_CASE = "glare_and_wall"
CLEAN_CASE = "glare_and_wall_clean"
TRUTH_RADIUS = 1.5
WALL_REACH = 4.0


def say(message):
    print(f"false_peaks: {message}", flush=True)


def regions(case):
    """Wall columns or rows and glare bands of a case, as (kind, axis, centre, half width)."""
    found = []
    for feature in case.get("scene", {}).get("features", []):
        if feature["kind"] not in ("wall", "glare"):
            continue
        axis = "x" if "column" in feature else "y"
        centre = float(feature["column"] if axis == "x" else feature["row"])
        half = WALL_REACH if feature["kind"] == "wall" else float(feature.get("width", 8))
        found.append((feature["kind"], axis, centre, half))
    return found


def false_peaks(name, build):
    """Per sensor frame: detected peaks, false peaks, and false peaks near each wall or glare band."""
    case_dir = Path(build).resolve() / "false_peaks" / name
    case_dir.mkdir(parents=True, exist_ok=True)

    # Render the scene
    say(f"scene {name} into {case_dir}")
    result = subprocess.run(
        [sys.executable, SCENE, "--case", CASES_DIR / f"{name}.yaml", "--out", case_dir],
        capture_output=True,
        text=True,
        check=False,
    )
    if result.returncode != 0:
        raise RuntimeError(f"scene {name} exited with {result.returncode}: {result.stderr.strip()[-300:]}")

    # Detect and fit with the front-end model
    say(f"front-end model on {name}")
    frames = run_front_end(read_beats(case_dir / "beats.txt"), read_reg_writes(case_dir / "regs.txt"))
    truth = np.load(case_dir / "truth.npz")
    starts = list(truth["frame_start"])
    places = regions(apv_scene.load_case(CASES_DIR / f"{name}.yaml"))

    rows = []
    for frame in frames:
        if frame.fifo_drops:
            raise RuntimeError(f"{name} frame {frame.number}: FIFO drops are not modelled")
        if frame.first_beat not in starts:
            raise RuntimeError(f"{name} frame {frame.number}: no sensor frame starts at beat {frame.first_beat}")
        sensor = starts.index(frame.first_beat)
        chosen = truth["frame"] == sensor
        truth_x, truth_y = truth["x"][chosen], truth["y"][chosen]

        # Take fitted positions, and the peak pixel for peaks past the cap
        x = np.array([peak["x"] for peak in frame.peaks], dtype=float)
        y = np.array([peak["y"] for peak in frame.peaks], dtype=float)
        stored = len(frame.particles)
        x[:stored] = frame.particles[:, 0] / 32
        y[:stored] = frame.particles[:, 1] / 32

        # Match every peak against the truth of its frame
        if len(truth_x):
            spread = np.hypot(x[:, None] - truth_x[None, :], y[:, None] - truth_y[None, :])
            distance = spread.min(axis=1) if len(x) else np.zeros(0)
            missed = int((spread.min(axis=0) > TRUTH_RADIUS).sum()) if len(x) else len(truth_x)
        else:
            distance = np.full(len(x), np.inf)
            missed = 0
        false = distance > TRUTH_RADIUS

        # Count false peaks at the frame edge apart, because the truth leaves out particles centred outside
        edge = (x < TRUTH_RADIUS) | (y < TRUTH_RADIUS) | (x > frame.width - 1 - TRUTH_RADIUS)
        edge |= y > frame.height - 1 - TRUTH_RADIUS

        # Count false peaks near each wall or glare band
        near = {}
        for kind, axis, centre, half in places:
            position = x if axis == "x" else y
            near[kind] = near.get(kind, 0) + int((false & (np.abs(position - centre) <= half)).sum())
        rows.append(
            {
                "frame": frame.number,
                "truth": len(truth_x),
                "peaks": len(x),
                "false": int(false.sum()),
                "edge": int((false & edge).sum()),
                "missed": missed,
                "near": near,
            }
        )
    if not rows:
        raise RuntimeError(f"{name}: the model returned no frame")
    return rows, places


def table(lit, clean, places):
    kinds = sorted({kind for kind, _, _, _ in places})
    columns = [("truth", "Particles"), ("missed", "Clean missed"), ("false", "Clean false"), ("edge", "at edge")]
    lit_columns = [("missed", "Lit missed"), ("false", "Lit false"), ("edge", "at edge")]
    header = ["Frame"] + [title for _, title in columns + lit_columns] + [f"near {kind}" for kind in kinds]
    lines = []
    for clean_row, lit_row in zip(clean, lit):
        lines.append(
            [str(lit_row["frame"])]
            + [str(clean_row[key]) for key, _ in columns]
            + [str(lit_row[key]) for key, _ in lit_columns]
            + [str(lit_row["near"].get(kind, 0)) for kind in kinds]
        )
    lines.append(
        ["Total"]
        + [str(sum(row[key] for row in clean)) for key, _ in columns]
        + [str(sum(row[key] for row in lit)) for key, _ in lit_columns]
        + [str(sum(row["near"].get(kind, 0) for row in lit)) for kind in kinds]
    )

    # Print as a reStructuredText simple table
    widths = [max(len(header[column]), *(len(line[column]) for line in lines)) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
    print(rule)
    for line in lines:
        print("  ".join(text.rjust(width) for text, width in zip(line, widths)).rstrip())
    print(rule)


def main():
    parser = argparse.ArgumentParser(description="Count false peaks in a lit scene and its clean copy.")
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    try:
        lit, places = false_peaks(LIT_CASE, args.build)
        clean, _ = false_peaks(CLEAN_CASE, args.build)
        if len(lit) != len(clean):
            raise RuntimeError(f"{LIT_CASE} has {len(lit)} frames and {CLEAN_CASE} {len(clean)}")
        if not places:
            raise RuntimeError(f"{LIT_CASE} has no wall or glare band")
    except Exception as error:
        say(f"cannot run: {error}")
        sys.exit(1)

    # Report the regions, then the table
    for kind, axis, centre, half in places:
        line = "column" if axis == "x" else "row"
        say(f"{kind} at {line} {centre:g}, counted within {half:g} pixels")
    say(f"a peak is false when no truth particle lies within {TRUTH_RADIUS} pixels of its fitted position")
    table(lit, clean, places)


if __name__ == "__main__":
    main()
