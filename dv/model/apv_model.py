#!/usr/bin/env python3
# Arua-PTV reference model

import argparse
import dataclasses
import importlib.util
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import apv_records as rec  # noqa: E402
from apv_link_model import LinkModel, run_linking  # noqa: E402


def load_front_end():
    if importlib.util.find_spec("apv_front_model") is None:
        sys.exit("apv_model: dv/model/apv_front_model.py is missing, so no expected records can be made")
    import apv_front_model

    if not hasattr(apv_front_model, "run_front_end"):
        sys.exit("apv_model: apv_front_model has no run_front_end()")
    return apv_front_model.run_front_end


def read_beats(path):
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 3 or fields[1] not in ("0", "1") or fields[2] not in ("0", "1"):
                sys.exit(f"apv_model: {path}:{number}: bad beat line {line.rstrip()!r}")
            beats.append((int(fields[0], 16), int(fields[1]), int(fields[2])))
    return beats


def read_reg_writes(path):
    writes = []
    if not os.path.exists(path):
        return writes
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 3:
                sys.exit(f"apv_model: {path}:{number}: bad register line {line.rstrip()!r}")
            writes.append((int(fields[0]), int(fields[1], 16), int(fields[2], 16)))
    return writes


def to_json(value):
    if isinstance(value, np.ndarray):
        return value.tolist()
    if isinstance(value, np.generic):
        return value.item()
    if dataclasses.is_dataclass(value):
        return dataclasses.asdict(value)
    if isinstance(value, (set, tuple)):
        return list(value)
    return str(value)


def frame_summary(frame):
    summary = {}
    if dataclasses.is_dataclass(frame):
        names = [field.name for field in dataclasses.fields(frame)]
    else:
        names = list(vars(frame))
    for name in names:
        summary[name] = getattr(frame, name)
    summary["stored"] = int(len(frame.particles))
    return summary


def main():
    parser = argparse.ArgumentParser(description="Write the expected Arua-PTV records of a test case.")
    parser.add_argument("--case-dir", required=True, help="folder with beats.txt and regs.txt")
    parser.add_argument("--max-particles", type=int, default=8192)
    parser.add_argument("--max-tracks", type=int, default=8192)
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args()

    def progress(text):
        if not args.quiet:
            print(f"apv_model: {text}", flush=True)

    run_front_end = load_front_end()
    started = time.monotonic()

    # Read the stimulus
    beats = read_beats(os.path.join(args.case_dir, "beats.txt"))
    writes = read_reg_writes(os.path.join(args.case_dir, "regs.txt"))
    progress(f"{len(beats)} beats, {len(writes)} register writes")

    # Run the front end
    front_stats = {}
    frames = run_front_end(beats, writes, max_particles=args.max_particles, stats=front_stats)
    stored = sum(len(frame.particles) for frame in frames)
    progress(f"front end: {len(frames)} frames, {stored} particles stored ({time.monotonic() - started:.1f} s)")

    # Link and write the records
    model = LinkModel(args.max_tracks)
    records = run_linking(frames, max_tracks=args.max_tracks, model=model)
    rec.write_records(os.path.join(args.case_dir, "expected.txt"), records)
    progress(
        f"linking: {len(model.batches)} batches, {len(records)} records, "
        f"born {model.stats['born']}, ended {model.stats['ended']}, "
        f"link drops {model.stats['drop_link']} ({time.monotonic() - started:.1f} s)"
    )

    # Keep the intermediate results for debugging
    summary = {
        "frames": [frame_summary(frame) for frame in frames],
        "batches": model.batches,
        "stats": model.stats,
        "records": len(records),
        "input_errors": front_stats.get("input_errors", 0),
    }
    with open(os.path.join(args.case_dir, "model.json"), "w") as handle:
        json.dump(summary, handle, default=to_json)
    progress(f"wrote expected.txt and model.json in {args.case_dir}")


if __name__ == "__main__":
    main()
