#!/usr/bin/env python3
# First linking over many scene seeds

import argparse
import concurrent.futures
import os
import statistics
import sys
from pathlib import Path

import yaml

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure_case as mc  # noqa: E402
import measure_linktime as linktime  # noqa: E402
import apv_records as rec  # noqa: E402

TAG = "measure-linktime-sweep"
CONDITIONS = (
    ("A", "link_time_sweep_a", "the scene of link_time_rotating_max_radii"),
    ("B", "link_time_sweep_b", "8,192 particles 4 pixels apart, read noise 2 codes, no shot noise"),
    ("C", "link_time_sweep_c", "8,192 particles 4 pixels apart, background 20 codes, read noise 2 codes, shot noise"),
)


def write_cases(build, seeds):
    """Case files of every seed, the templates with the scene seed replaced, alternating the conditions."""
    folder = Path(build).resolve() / "measure" / "sweep_cases"
    folder.mkdir(parents=True, exist_ok=True)
    templates = {}
    for condition, template, _ in CONDITIONS:
        path = mc.CASES_DIR / f"{template}.yaml"
        try:
            templates[condition] = yaml.safe_load(path.read_text())
            templates[condition]["scene"]["seed"]
        except (OSError, KeyError, TypeError, yaml.YAMLError) as error:
            raise mc.CannotRun(f"template {path} unreadable: {error!r}") from None
    digits = max(2, len(str(seeds)))
    cases = []
    for number in range(1, seeds + 1):
        for condition, template, _ in CONDITIONS:
            case = templates[condition]
            name = f"{template}_{number:0{digits}d}"
            case["scene"]["seed"] = name
            path = folder / f"{name}.yaml"
            path.write_text(yaml.safe_dump(case, sort_keys=False))
            cases.append((condition, name, path))
    mc.say(TAG, f"wrote {len(cases)} case files to {folder}")
    return cases


def first_difference(case_dir):
    """The first record of the RTL that differs from the model's, or why none can be named."""
    expected = rec.read_records(case_dir / "expected.txt")
    path = case_dir / "actual.txt"
    actual = rec.read_records(path) if path.exists() else []
    for index, (want, got) in enumerate(zip(expected, actual)):
        if want != got:
            return (f"record {index} of {len(expected)}: expected {rec.format_beats(*want)}, "
                    f"actual {rec.format_beats(*got)}")
    if len(actual) > len(expected):
        return f"record {len(expected)} was not expected: {rec.format_beats(*actual[len(expected)])}"
    return f"no record differs, {len(actual)} of {len(expected)} received"


def measure_seed(build, condition, name, case_file):
    """Linking 0 of one seed and whether the seed passed, which fails alone when it cannot be measured."""
    tag = f"{TAG} {name}"
    outcome = {"condition": condition, "name": name, "status": 1, "simulated": False, "matched": False,
               "first": None, "difference": None}
    try:
        case_dir, outcome["matched"], reason = mc.run(tag, name, build, extra=["+read_link_stats"],
                                                      case_file=case_file)
        outcome["simulated"] = True
        with mc.OUTPUT_LOCK:
            if not outcome["matched"]:
                outcome["difference"] = first_difference(case_dir)
                mc.say(tag, f"first difference from the model: {outcome['difference']}")
            _, stats, _ = linktime.link_stats(case_dir)
            outcome["first"] = next((item for item in stats if item["name"] == "0"), None)
            outcome["status"], _ = linktime.judge(tag, case_dir, outcome["matched"], reason)
            if outcome["first"] is None:
                raise mc.CannotRun("sim.log holds no LINKSTAT line of linking 0")
    except (mc.CannotRun, OSError, KeyError, TypeError, ValueError) as error:
        mc.say(tag, f"FAIL, cannot measure: {error}")
        outcome["status"] = 1
    return outcome


def passed(outcome):
    first = outcome["first"]
    return (outcome["status"] == 0 and outcome["matched"] and first is not None
            and first["cycles"] <= linktime.TARGET_CYCLES)


def summarize(label, outcomes):
    """Print worst, mean, standard deviation, least and count over the limit of linking 0."""
    measured = [outcome for outcome in outcomes if outcome["first"] is not None and outcome["matched"]]
    if not measured:
        mc.say(TAG, f"{label}: no figures from {len(outcomes)} seeds")
        return
    cycles = [outcome["first"]["cycles"] for outcome in measured]
    tracks = [outcome["first"]["tracks"] for outcome in measured]
    worst = max(measured, key=lambda outcome: outcome["first"]["cycles"])
    deviation = f"{statistics.stdev(cycles):,.0f}" if len(cycles) > 1 else "-"
    over = sum(value > linktime.TARGET_CYCLES for value in cycles)
    mc.say(TAG, f"{label}: {len(measured)} of {len(outcomes)} seeds measured, worst {max(cycles):,} "
           f"({worst['name']}), mean {statistics.mean(cycles):,.0f}, standard deviation {deviation}, "
           f"least {min(cycles):,}, {over} over {linktime.TARGET_CYCLES:,}, {min(tracks):,} to {max(tracks):,} "
           f"one-point tracks")


def sweep(build, seeds):
    cases = write_cases(build, seeds)
    with concurrent.futures.ThreadPoolExecutor(max_workers=linktime.SIMULATIONS_AT_ONCE) as pool:
        futures = [pool.submit(measure_seed, build, *case) for case in cases]
        outcomes = [future.result() for future in futures]
    outcomes.sort(key=lambda outcome: outcome["name"])

    # List linking 0 of every seed
    mc.say(TAG, f"{'seed':<24} {'linking 0':>10} {'one-point':>10} {'records':>9} {'verdict':>8}")
    for outcome in outcomes:
        first = outcome["first"]
        cycles = "-" if first is None else f"{first['cycles']:,}"
        tracks = "-" if first is None else f"{first['tracks']:,}"
        records = "match" if outcome["matched"] else "FAILED" if outcome["simulated"] else "not run"
        mc.say(TAG, f"{outcome['name']:<24} {cycles:>10} {tracks:>10} {records:>9} "
               f"{'PASS' if passed(outcome) else 'FAIL':>8}")
    for outcome in outcomes:
        if outcome["difference"]:
            mc.say(TAG, f"{outcome['name']}: {outcome['difference']}")

    # Close with the spread of each condition and of all of them
    for condition, template, text in CONDITIONS:
        summarize(f"condition {condition} ({template}, {text})",
                  [outcome for outcome in outcomes if outcome["condition"] == condition])
    summarize("all conditions", outcomes)
    failed = [outcome["name"] for outcome in outcomes if not passed(outcome)]
    if failed:
        mc.say(TAG, f"FAIL, {len(failed)} of {len(outcomes)} seeds: {', '.join(failed)}")
        return 1
    mc.say(TAG, f"PASS, linking 0 within {linktime.TARGET_CYCLES:,} cycles and records matching on all "
           f"{len(outcomes)} seeds")
    return 0


def main():
    parser = argparse.ArgumentParser(
        description="Measure the first linking at r1 7.5, r2 7.5 and rb 24 pixels on many seeds.")
    parser.add_argument("--seeds", type=int, default=30, help="scene seeds for each condition")
    parser.add_argument("--build", default=mc.environment_build())
    args = parser.parse_args()
    if args.seeds < 1:
        parser.error("--seeds must be at least 1")
    mc.main_wrapper(TAG, lambda: sweep(args.build, args.seeds))


if __name__ == "__main__":
    main()
