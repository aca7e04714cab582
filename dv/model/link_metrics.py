#!/usr/bin/env python3
# Link correctness against ground truth

import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import apv_records as rec  # noqa: E402

CELL = 4.0


class TruthFrames:
    """Ground-truth particles of every sensor frame, binned for nearest look-ups."""

    def __init__(self, path):
        truth = np.load(path)
        self.frames = {}
        for frame in np.unique(truth["frame"]):
            chosen = truth["frame"] == frame
            x = truth["x"][chosen].astype(float)
            y = truth["y"][chosen].astype(float)
            ident = truth["id"][chosen].astype(np.int64)
            cells = {}
            for index, (px, py) in enumerate(zip(x.tolist(), y.tolist())):
                cells.setdefault((math.floor(px / CELL), math.floor(py / CELL)), []).append(index)
            self.frames[int(frame)] = (x, y, ident, cells)

    def identify(self, frame, px, py, radius):
        """Return (truth id, distance) of the nearest truth particle within radius, or (None, None)."""
        if frame not in self.frames:
            return None, None
        x, y, ident, cells = self.frames[frame]
        reach = int(math.ceil(radius / CELL))
        home = (math.floor(px / CELL), math.floor(py / CELL))
        best = None
        for cell_y in range(home[1] - reach, home[1] + reach + 1):
            for cell_x in range(home[0] - reach, home[0] + reach + 1):
                for index in cells.get((cell_x, cell_y), ()):
                    distance = math.hypot(x[index] - px, y[index] - py)
                    if distance <= radius and (best is None or distance < best[1]):
                        best = (int(ident[index]), distance)
        return best if best else (None, None)


def measure(truth, records, radius, frame_offset=0, report=print):
    previous = {}
    counts = {"links": 0, "correct": 0, "wrong": 0, "gap_links": 0, "gap_correct": 0, "unmatched": 0}
    wrong = []
    for beat0, beat1 in records:
        record = rec.decode(beat0, beat1)
        if record.rtype not in (rec.REC_TRK, rec.REC_NEW):
            continue
        frame = record.frame + frame_offset
        ident, _ = truth.identify(frame, record.x / 32, record.y / 32, radius)
        point = (frame, ident, record.x, record.y)
        if record.rtype == rec.REC_TRK and record.track_id in previous:
            before = previous[record.track_id]
            counts["links"] += 1
            gap = frame - before[0] > 1
            good = ident is not None and ident == before[1]
            if ident is None or before[1] is None:
                counts["unmatched"] += 1
            if gap:
                counts["gap_links"] += 1
                counts["gap_correct"] += good
            if good:
                counts["correct"] += 1
            else:
                counts["wrong"] += 1
                wrong.append((frame, record.track_id, before[1], ident))
                report(
                    f"wrong link: frame {frame} track {record.track_id} expected particle {before[1]} "
                    f"found {ident} at ({record.x / 32:.3f}, {record.y / 32:.3f})"
                    + (f", previous point in frame {before[0]}" if gap else "")
                )
        previous[record.track_id] = point
    counts["percent"] = 100.0 * counts["correct"] / counts["links"] if counts["links"] else 0.0
    judged = counts["links"] - counts["unmatched"]
    counts["percent_matched"] = 100.0 * (counts["correct"] / judged) if judged else 0.0
    return counts, wrong


def main():
    parser = argparse.ArgumentParser(description="Count correct links of a record stream against truth.npz.")
    parser.add_argument("--truth", required=True, help="truth.npz of the scene generator")
    parser.add_argument("--records", required=True, help="records in expected.txt format")
    parser.add_argument("--radius", type=float, default=1.5, help="largest fit error in pixels for a match")
    parser.add_argument("--frame-offset", type=int, default=0, help="sensor frame of record frame 0")
    parser.add_argument("--min-percent", type=float, default=None, help="fail below this share of correct links")
    parser.add_argument("--json", help="write the counts to this file")
    args = parser.parse_args()

    # Load the inputs
    truth = TruthFrames(args.truth)
    records = rec.read_records(args.records)
    print(f"link_metrics: {len(records)} records, {len(truth.frames)} truth frames", flush=True)

    # Count and report
    counts, _ = measure(truth, records, args.radius, args.frame_offset)
    print(
        f"link_metrics: {counts['links']} links, {counts['correct']} correct ({counts['percent']:.3f}%), "
        f"{counts['wrong']} wrong, {counts['gap_links']} across a gap ({counts['gap_correct']} correct)"
    )
    print(
        f"link_metrics: {counts['unmatched']} links have a point with no truth particle within {args.radius} pixel, "
        f"{counts['percent_matched']:.3f}% correct without them"
    )
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(counts, handle, indent=1)

    # Judge against the target
    if counts["links"] == 0:
        sys.exit("link_metrics: FAIL, no links to measure")
    if args.min_percent is not None and counts["percent"] < args.min_percent:
        sys.exit(f"link_metrics: FAIL, {counts['percent']:.3f}% correct is below {args.min_percent}%")
    if args.min_percent is not None:
        print(f"link_metrics: PASS, {counts['percent']:.3f}% correct, target {args.min_percent}%")


if __name__ == "__main__":
    main()
