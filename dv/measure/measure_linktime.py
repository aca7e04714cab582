#!/usr/bin/env python3
# Linking time in a rotating flow

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure_case as mc  # noqa: E402

TARGET_CYCLES = 400_000
CASE = "link_time_rotating"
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


def linking_time(build):
    case_dir, ran, reason = mc.run(TAG, CASE, build, extra=["+read_link_stats"])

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

    # Print the registers beside the window seen at the ports, which bounds LINK_CYCLES from above
    windows = port_windows(lines, mc.read_knobs(case_dir), FRAME_WIDTH, FRAME_HEIGHT, batches)
    mc.say(TAG, f"{'linking':>9} {'cycles':>9} {'search':>9} {'coast':>8} {'update':>8} {'tracks':>7} {'ports':>9} "
           f"{'new':>6} {'verdict':>8}")
    for index, item in enumerate(stats):
        window = windows[index] if index < len(windows) else None
        item["window"] = window
        verdict = "met" if item["cycles"] <= TARGET_CYCLES else "MISSED"
        mc.say(TAG, f"{item['name']:>9} {item['cycles']:>9} {item['search']:>9} {item['coast']:>8} "
               f"{item['update']:>8} {item['tracks']:>7} {'-' if window is None else window:>9} {item['new']:>6} "
               f"{verdict:>8}")
    if all(item["window"] is None for item in stats):
        mc.say(TAG, "no EOB notes in sim.log, so LINK_CYCLES is not checked against the ports")
    idle = [item["name"] for item in stats if item["cycles"] == 0]
    if idle:
        raise mc.CannotRun(f"LINK_CYCLES reads 0 after linkings {idle}, so the LINK registers do not work")
    beyond = [item for item in stats if item["window"] is not None and item["cycles"] > item["window"]]
    for item in beyond:
        mc.say(TAG, f"  linking {item['name']}: LINK_CYCLES {item['cycles']} exceeds the port window {item['window']}")
    phases = [item for item in stats if item["search"] + item["coast"] + item["update"] > item["cycles"]]
    for item in phases:
        mc.say(TAG, f"  linking {item['name']}: its phases add up to more than LINK_CYCLES")

    # Compare LINK_TRACKS with the live tracks at the start of each linking in the model
    miscounted = [item for item in stats if item["tracks"] != item["model_tracks"]]
    for item in miscounted:
        mc.say(TAG, f"  linking {item['name']}: LINK_TRACKS {item['tracks']}, the model starts it with "
               f"{item['model_tracks']} live tracks")

    # Judge every linking, the first frame's update pass and the first linking of the run included
    missed = [item for item in stats if item["cycles"] > TARGET_CYCLES]
    worst = max(stats, key=lambda item: item["cycles"])
    figure = (f"worst {worst['cycles']} cycles (linking {worst['name']}: search {worst['search']}, "
              f"coast {worst['coast']}, update {worst['update']}, {worst['tracks']} live tracks) over "
              f"{len(stats)} linkings, {len(missed)} over the specification's limit of {TARGET_CYCLES}")
    if not ran:
        mc.say(TAG, f"partial figure, not a result: {figure}")
        return mc.verdict(TAG, f"simulation failed ({reason})", False, False)
    if beyond or phases or miscounted:
        figure += ", and the LINK registers disagree with the ports, the model or themselves"
    return mc.verdict(TAG, figure, not missed and not (beyond or phases or miscounted), True)


def main():
    parser = argparse.ArgumentParser(description="Measure the linking time with the LINK registers.")
    parser.add_argument("--build", default=mc.environment_build())
    args = parser.parse_args()
    mc.main_wrapper(TAG, lambda: linking_time(args.build))


if __name__ == "__main__":
    main()
