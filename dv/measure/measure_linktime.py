#!/usr/bin/env python3
# Linking time in a rotating flow

import argparse
import concurrent.futures
import os
import re
import sys

import yaml

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure_case as mc  # noqa: E402
import apv_records as rec  # noqa: E402

TARGET_CYCLES = 400_000
RESET_RADII = "r1 6, r2 2.5 and rb 20 pixels"
MAX_RADII = "r1 7.5, r2 7.5 and rb 24 pixels"
CASES = (
    ("link_time_rotating", RESET_RADII),
    ("link_time_rotating_max_radii", MAX_RADII),
    ("link_time_rotating_max_radii_b", MAX_RADII),
    ("link_time_rotating_max_radii_c", MAX_RADII),
    ("link_time_rotating_max_radii_d", MAX_RADII),
    ("link_time_rotating_max_radii_e", MAX_RADII),
    ("link_time_rotating_max_radii_dense", MAX_RADII),
)
SIMULATIONS_AT_ONCE = 3
TAG = "measure-linktime"
FRAME_WIDTH = 1280
FRAME_HEIGHT = 1024
LINKSTAT = re.compile(
    r"LINKSTAT frame=(\d+) cycles=(\d+) search=(\d+) coast=(\d+) update=(\d+) tracks=(\d+)\s*$"
)
FRAME_START = re.compile(r"\[(\d+)\] sensor: frame (\d+) of the stream starts at beat")
EOB_TAKEN = re.compile(r"\[\d+\] batch of frame (\d+): EOB taken at cycle (\d+)")


def port_windows(lines, knobs, width, height, batches):
    """Cycles from the close of the last frame a linking needs, or the previous EOB, to its EOB at the host."""
    starts = {}
    taken = []
    for line in lines:
        match = FRAME_START.search(line)
        if match:
            starts[int(match.group(2))] = int(match.group(1))
        match = EOB_TAKEN.search(line)
        if match:
            taken.append(int(match.group(2)))
    frame_cycles = width // 4 * height + (height - 1) * knobs.get("hblank", 0)
    windows = []
    for index, (batch, cycle) in enumerate(zip(batches, taken)):
        needed = batch["frame"] if batch.get("first") else batch["frame"] + 1
        if needed not in starts:
            windows.append(None)
            continue
        begin = starts[needed] + frame_cycles - 1
        if index > 0:
            begin = max(begin, taken[index - 1])
        windows.append(cycle - begin)
    return windows


def late_path(case_dir):
    """Late bit, late END records and link drops of every batch the RTL sent, in stream order."""
    path = case_dir / "actual.txt"
    if not path.exists():
        return []
    batches = []
    late_ends = 0
    for beat0, beat1 in rec.read_records(path):
        record = rec.decode(beat0, beat1)
        if record.rtype == rec.REC_END and record.flags == rec.END_LATE:
            late_ends += 1
        elif record.rtype == rec.REC_EOB:
            batches.append({"frame": record.frame, "late": bool(record.flags & rec.EOB_LATE),
                            "late_ends": late_ends, "link_drops": record.link_drops})
            late_ends = 0
    return batches


def linking_time(build, name, tag):
    case_dir, ran, reason = mc.run(tag, name, build, extra=["+read_link_stats"])
    with mc.OUTPUT_LOCK:
        return judge(tag, case_dir, ran, reason)


def link_stats(case_dir):
    """LINKSTAT figures of sim.log, each paired with the model's batch at the same place in the stream."""
    # Collect the figures read after every EOB record, the first frame's update pass included
    stats = []
    lines = (case_dir / "sim.log").read_text(errors="replace").splitlines()
    for line in lines:
        if line.startswith("LINKSTAT"):
            match = LINKSTAT.match(line)
            if not match:
                raise mc.CannotRun(f"unparsed line in sim.log: {line}")
            frame, cycles, search, coast, update, tracks = (int(value) for value in match.groups())
            stats.append({"frame": frame, "cycles": cycles, "search": search, "coast": coast, "update": update,
                          "tracks": tracks})
    if not stats:
        raise mc.CannotRun("the testbench printed no LINKSTAT line (it needs +read_link_stats)")

    # Pair every figure with the model's batch of the same place in the stream
    batches = mc.model_batches(case_dir)
    if any("frame" not in batch or "live_at_start" not in batch for batch in batches):
        raise mc.CannotRun("model.json batches carry no frame or live_at_start")
    if [item["frame"] for item in stats] != [batch["frame"] for batch in batches[: len(stats)]]:
        raise mc.CannotRun("the EOB frames read back differ from the model's batches")
    for item, batch in zip(stats, batches):
        item["name"] = f"first {item['frame']}" if batch.get("first") else f"{item['frame'] - 1}"
        item["model_tracks"] = batch["live_at_start"]
        item["new"] = batch["new"]
        item["first_pass"] = bool(batch.get("first"))
    return lines, stats, batches


def judge(tag, case_dir, ran, reason):
    lines, stats, batches = link_stats(case_dir)

    # Print the registers beside the window seen at the ports, which bounds LINK_CYCLES from above
    windows = port_windows(lines, mc.read_knobs(case_dir), FRAME_WIDTH, FRAME_HEIGHT, batches)
    mc.say(tag, f"{'linking':>9} {'cycles':>9} {'search':>9} {'coast':>8} {'update':>8} {'tracks':>7} {'ports':>9} "
           f"{'new':>6} {'verdict':>8}")
    for index, item in enumerate(stats):
        window = windows[index] if index < len(windows) else None
        item["window"] = window
        verdict = "met" if item["cycles"] <= TARGET_CYCLES else "MISSED"
        mc.say(tag, f"{item['name']:>9} {item['cycles']:>9} {item['search']:>9} {item['coast']:>8} "
               f"{item['update']:>8} {item['tracks']:>7} {'-' if window is None else window:>9} {item['new']:>6} "
               f"{verdict:>8}")
    if all(item["window"] is None for item in stats):
        mc.say(tag, "no EOB notes in sim.log, so LINK_CYCLES is not checked against the ports")
    idle = [item["name"] for item in stats if item["cycles"] == 0]
    if idle:
        raise mc.CannotRun(f"LINK_CYCLES reads 0 after linkings {idle}, so the LINK registers do not work")
    beyond = [item for item in stats if item["window"] is not None and item["cycles"] > item["window"]]
    for item in beyond:
        mc.say(tag, f"  linking {item['name']}: LINK_CYCLES {item['cycles']} exceeds the port window {item['window']}")
    phases = [item for item in stats if item["search"] + item["coast"] + item["update"] > item["cycles"]]
    for item in phases:
        mc.say(tag, f"  linking {item['name']}: its phases add up to more than LINK_CYCLES")

    # Compare LINK_TRACKS with the live tracks at the start of each linking in the model
    miscounted = [item for item in stats if item["tracks"] != item["model_tracks"]]
    for item in miscounted:
        mc.say(tag, f"  linking {item['name']}: LINK_TRACKS {item['tracks']}, the model starts it with "
               f"{item['model_tracks']} live tracks")

    # Judge every linking, the first frame's update pass and the first linking of the run included
    missed = [item for item in stats if item["cycles"] > TARGET_CYCLES]

    # Show what the late path did after each linking over the limit, from the records sent
    sent = late_path(case_dir)
    for item in missed:
        index = stats.index(item)
        if index >= len(sent):
            mc.say(tag, f"  linking {item['name']}: over the limit, and its batch was not received")
            continue
        batch = sent[index]
        mc.say(tag, f"  linking {item['name']}: over the limit by {item['cycles'] - TARGET_CYCLES} cycles, "
               f"batch {'late' if batch['late'] else 'not late'}, {batch['late_ends']} late END records, "
               f"{batch['link_drops']} link drops")
        if index + 1 < len(stats) and index + 1 < len(sent):
            following = stats[index + 1]
            within = following["cycles"] <= TARGET_CYCLES
            mc.say(tag, f"  linking {following['name']}: {following['cycles']} cycles, "
                   f"{'late' if sent[index + 1]['late'] else 'not late'}, "
                   f"{'within' if within else 'over'} the limit")
        else:
            mc.say(tag, f"  linking {item['name']}: no later linking was read, so recovery is not shown")
    late = [f"frame {batch['frame']} ({batch['late_ends']} late END records)" for batch in sent
            if batch["late"] or batch["late_ends"]]
    if late:
        mc.say(tag, f"  late batches in the records sent, which the model does not predict: {', '.join(late)}")

    worst = max(stats, key=lambda item: item["cycles"])
    figure = (f"worst {worst['cycles']} cycles (linking {worst['name']}: search {worst['search']}, "
              f"coast {worst['coast']}, update {worst['update']}, {worst['tracks']} live tracks) over "
              f"{len(stats)} linkings, {len(missed)} over the specification's limit of {TARGET_CYCLES}")
    if not ran:
        mc.say(tag, f"partial figure, not a result: {figure}")
        return mc.verdict(tag, f"simulation failed ({reason})", False, False), None
    if beyond or phases or miscounted:
        figure += ", and the LINK registers disagree with the ports, the model or themselves"
    first = next((item for item in stats if not item["first_pass"]), None)
    if first is None:
        mc.say(tag, "no linking after the first frame's update pass was read")
        return mc.verdict(tag, figure, False, True), None
    status = mc.verdict(tag, figure, not missed and not (beyond or phases or miscounted), True)
    return status, {"first": first, "worst": worst}


def measure_case(build, name, radii):
    """Status, scene seed and figures of one case, which fails alone when it cannot be measured."""
    tag = f"{TAG} {name}"
    try:
        seed = yaml.safe_load((mc.CASES_DIR / f"{name}.yaml").read_text())["scene"]["seed"]
        mc.say(tag, f"{radii}, scene seed {seed}")
        status, figures = linking_time(build, name, tag)
    except (mc.CannotRun, OSError, KeyError, TypeError, ValueError, yaml.YAMLError) as error:
        mc.say(tag, f"FAIL, cannot measure: {error}")
        return 1, None, None
    return status, seed, figures


def all_cases(build):
    with concurrent.futures.ThreadPoolExecutor(max_workers=SIMULATIONS_AT_ONCE) as pool:
        futures = [(name, radii, pool.submit(measure_case, build, name, radii)) for name, radii in CASES]
        outcomes = [(name, radii, *future.result()) for name, radii, future in futures]

    # Close with one line per case
    for name, radii, status, seed, figures in outcomes:
        if figures is None:
            mc.say(TAG, f"{name}: FAIL, no figures")
            continue
        first, worst = figures["first"], figures["worst"]
        mc.say(TAG, f"{name} (seed {seed}, {radii}): {'PASS' if status == 0 else 'FAIL'}, "
               f"first linking {first['cycles']} cycles with {first['tracks']} one-point tracks, worst "
               f"{worst['cycles']} cycles ({worst['name']}, {worst['tracks']} live tracks)")

    # Take the worst first linking over the cases of the largest radii
    largest = [outcome for outcome in outcomes if outcome[1] == MAX_RADII]
    measured = [outcome for outcome in largest if outcome[4] is not None]
    if measured:
        name, _, _, seed, figures = max(measured, key=lambda outcome: outcome[4]["first"]["cycles"])
        first = figures["first"]
        tracks = [outcome[4]["first"]["tracks"] for outcome in measured]
        mc.say(TAG, f"worst first linking at {MAX_RADII} over {len(measured)} of {len(largest)} "
               f"cases: {first['cycles']} cycles ({name}, seed {seed}, {first['tracks']} one-point tracks), "
               f"{min(tracks)} to {max(tracks)} one-point tracks over the cases, specification's limit "
               f"{TARGET_CYCLES}")
    if len(measured) < len(largest):
        mc.say(TAG, f"{len(largest) - len(measured)} cases of the largest radii gave no figures")
    return 1 if any(outcome[2] for outcome in outcomes) else 0


def main():
    parser = argparse.ArgumentParser(description="Measure the linking time with the LINK registers.")
    parser.add_argument("--build", default=mc.environment_build())
    args = parser.parse_args()
    mc.main_wrapper(TAG, lambda: all_cases(args.build))


if __name__ == "__main__":
    main()
