#!/usr/bin/env python3
"""Shrink a failing soak run to a short case."""

import argparse
import copy
import re
import sys
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "soak"))

import run_tests  # noqa: E402
from soak import late_in_rtl  # noqa: E402


def signature(reason):
    """The kind of a failure, so that a smaller case must fail the same way."""
    reason = " ".join(reason.split())
    if re.search(r"record \d+ of \d+ differs", reason):
        return "record differs"
    if "extra record" in reason:
        return "extra record"
    match = re.search(r"(Assertion failed in \S+|%Error: \S+|%Fatal: \S+)", reason)
    if match:
        return match.group(1)
    return re.sub(r"\d+", "N", reason)[:80]


def trims(case):
    """Smaller variants of a case, most helpful first."""
    scene = case.get("scene", {})
    tb = case.get("tb", {})

    # Fewer frames, dropping writes and edits past the end
    frames = scene.get("frames", 0)
    for target in sorted({3, 4, 6, frames // 2, frames - 1}):
        if 3 <= target < frames:
            smaller = copy.deepcopy(case)
            smaller["scene"]["frames"] = target
            smaller["writes"] = [write for write in smaller.get("writes", [])
                                 if not isinstance(write.get("at"), dict) or write["at"]["frame"] < target]
            if "stream" in smaller:
                smaller["stream"]["edits"] = [edit for edit in smaller["stream"]["edits"] if edit["frame"] < target]
            yield f"frames {target}", smaller

    # Quieter testbench
    for knob, value in (("reset_beat", None), ("poll", None), ("stall_pct", 0), ("bp_pct", 0),
                        ("hblank", 0), ("host_stall_record", None)):
        if knob in tb and tb[knob] != value:
            smaller = copy.deepcopy(case)
            if value is None:
                smaller["tb"].pop(knob)
                if knob == "host_stall_record":
                    smaller["tb"].pop("host_stall_cycles", None)
            else:
                smaller["tb"][knob] = value
            yield f"tb {knob} {value}", smaller

    # Fewer writes, edits and features, all of them first, then halves, then one at a time
    for key, label in (("writes", "write"), ("features", "feature"), ("edits", "edit")):
        holder = case if key == "writes" else scene if key == "features" else case.get("stream", {})
        count = len(holder.get(key, []))
        ranges = [(0, count, "all")] if count else []
        if count > 3:
            ranges += [(0, count // 2, "first half"), (count // 2, count, "second half")]
        ranges += [(index, index + 1, str(index)) for index in range(count)] if count > 1 else []
        for start, stop, which in ranges:
            smaller = copy.deepcopy(case)
            target = smaller if key == "writes" else smaller["scene"] if key == "features" else smaller["stream"]
            del target[key][start:stop]
            yield f"drop {label}s {which}", smaller

    # Fewer particles
    particles = scene.get("particles", {})
    if "churn" in scene:
        smaller = copy.deepcopy(case)
        smaller["scene"].pop("churn")
        yield "no churn", smaller
    for field in ("density", "count"):
        if particles.get(field, 0) > (0.0005 if field == "density" else 4):
            smaller = copy.deepcopy(case)
            value = particles[field] / 2
            smaller["scene"]["particles"][field] = round(value, 5) if field == "density" else int(value)
            yield f"{field} {smaller['scene']['particles'][field]}", smaller


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case file of the failing run")
    parser.add_argument("--build", default="build")
    parser.add_argument("--sim", help="testbench binary, <build>/sim/Vapv_tb by default")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--trials", type=int, default=40, help="most simulations to run")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    sim = Path(args.sim).resolve() if args.sim else build / "sim" / "Vapv_tb"
    source = Path(args.case)
    case = yaml.safe_load(source.read_text())
    stem = source.stem
    folder = build / "reduce" / stem
    folder.mkdir(parents=True, exist_ok=True)
    run_tests.CASES_DIR = folder

    # Try one variant as a case of its own
    trial = 0

    def fails(candidate):
        nonlocal trial
        trial += 1
        name = f"{stem}_r{trial}"
        candidate = copy.deepcopy(candidate)
        candidate["name"] = name
        (folder / f"{name}.yaml").write_text(yaml.safe_dump(candidate, sort_keys=False))
        _, passed, reason, seconds = run_tests.run_case(name, build, sim, args.timeout)

        # Mark a failure that a late linking explains, because its records depend on timing
        if not passed and late_in_rtl(build / "cases" / name):
            reason = "late linking in the RTL"
        return name, passed, reason, seconds

    # Confirm the failure first
    name, passed, reason, seconds = fails(case)
    if passed:
        sys.exit(f"reduce: {stem} passes, nothing to reduce")
    wanted = signature(reason)
    if wanted == signature("late linking in the RTL"):
        sys.exit(f"reduce: {stem} fails by a late linking, which depends on timing, so it is not reduced")
    print(f"reduce: {stem} fails as '{wanted}' ({seconds:.1f} s)", flush=True)

    # Take the first trim that fails the same way, then start over from it
    best, best_name = case, name
    progress = True
    while progress and trial < args.trials:
        progress = False
        for label, candidate in trims(best):
            if trial >= args.trials:
                break
            name, passed, reason, seconds = fails(candidate)
            kept = not passed and signature(reason) == wanted
            verdict = "kept" if kept else "passes" if passed else f"fails otherwise ({signature(reason)})"
            print(f"reduce: trial {trial}, {label}: {verdict} ({seconds:.1f} s)", flush=True)
            if kept:
                best, best_name, progress = candidate, name, True
                break

    print(f"reduce: smallest case {folder / (best_name + '.yaml')}", flush=True)
    print(f"reduce: logs in {build / 'cases' / best_name}", flush=True)


if __name__ == "__main__":
    main()
