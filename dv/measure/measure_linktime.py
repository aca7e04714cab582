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


def port_windows(lines, knobs, width, height):
    """Cycles from the last beat of frame k+2, or the previous EOB, to the EOB of linking k at the host."""
    starts = {}
    taken = {}
    for line in lines:
        match = FRAME_START.search(line)
        if match:
            starts[int(match.group(2))] = int(match.group(1))
        match = EOB_TAKEN.search(line)
        if match:
            taken[int(match.group(1)) - 1] = int(match.group(2))
    frame_cycles = width // 4 * height + (height - 1) * knobs.get("hblank", 0)
    windows = {}
    for linking, cycle in sorted(taken.items()):
        if linking + 2 not in starts:
            continue
        begin = max(starts[linking + 2] + frame_cycles - 1, taken.get(linking - 1, 0))
        windows[linking] = cycle - begin
    return windows


def linking_time(build):
    case_dir, ran, reason = mc.run(TAG, CASE, build, extra=["+read_link_stats"])

    # Collect the figures read after every EOB record
    stats = []
    lines = (case_dir / "sim.log").read_text(errors="replace").splitlines()
    for line in lines:
        if line.startswith("LINKSTAT"):
            match = LINKSTAT.match(line)
            if not match:
                raise mc.CannotRun(f"unparsed line in sim.log: {line}")
            frame, cycles, search, coast, update, tracks = (int(value) for value in match.groups())
            stats.append({"linking": frame - 1, "cycles": cycles, "search": search, "coast": coast,
                          "update": update, "tracks": tracks})
    if not stats:
        raise mc.CannotRun("the testbench printed no LINKSTAT line (it needs +read_link_stats)")

    # Print the registers beside the window seen at the ports, which bounds LINK_CYCLES from above
    windows = port_windows(lines, mc.read_knobs(case_dir), FRAME_WIDTH, FRAME_HEIGHT)
    batches = {record.frame - 1: record for record in mc.records(case_dir) if record.rtype == mc.rec.REC_EOB}
    mc.say(TAG, f"{'linking':>8} {'cycles':>9} {'search':>9} {'coast':>8} {'update':>8} {'tracks':>7} {'ports':>9} "
           f"{'born':>6} {'stored':>7}")
    for item in stats:
        window = windows.get(item["linking"])
        batch = batches.get(item["linking"])
        mc.say(TAG, f"{item['linking']:>8} {item['cycles']:>9} {item['search']:>9} {item['coast']:>8} "
               f"{item['update']:>8} {item['tracks']:>7} {'-' if window is None else window:>9} "
               f"{'-' if batch is None else batch.new:>6} {'-' if batch is None else batch.stored:>7}")
    if not windows:
        mc.say(TAG, "no EOB notes in sim.log, so LINK_CYCLES is not checked against the ports")
    idle = [item["linking"] for item in stats if item["cycles"] == 0]
    if idle:
        raise mc.CannotRun(f"LINK_CYCLES reads 0 after linkings {idle}, so the LINK registers do not work")
    beyond = [item for item in stats if item["cycles"] > windows.get(item["linking"], item["cycles"])]
    for item in beyond:
        mc.say(TAG, f"  linking {item['linking']}: LINK_CYCLES {item['cycles']} exceeds the port window "
               f"{windows[item['linking']]}")
    phases = [item for item in stats if item["search"] + item["coast"] + item["update"] > item["cycles"]]
    for item in phases:
        mc.say(TAG, f"  linking {item['linking']}: its phases add up to more than LINK_CYCLES")

    # Compare LINK_TRACKS with the live tracks that the records leave after the linking before
    live = [0] + [batch["live_tracks"] for batch in mc.model_batches(case_dir)]
    miscounted = [item for item in stats if item["linking"] < len(live) and item["tracks"] != live[item["linking"]]]
    for item in miscounted:
        mc.say(TAG, f"  linking {item['linking']}: LINK_TRACKS {item['tracks']}, the records leave "
               f"{live[item['linking']]} live tracks")

    # Judge every linking after the first, which starts with no track and is all births
    judged = [item for item in stats if item["linking"] >= 1]
    if not judged:
        raise mc.CannotRun("no linking after the first was read")
    worst = max(judged, key=lambda item: item["cycles"])
    figure = (f"worst {worst['cycles']} cycles per linking (linking {worst['linking']}: search {worst['search']}, "
              f"coast {worst['coast']}, update {worst['update']}, {worst['tracks']} live tracks) over "
              f"{len(judged)} linkings, target at most {TARGET_CYCLES}")
    if not ran:
        mc.say(TAG, f"partial figure, not a result: {figure}")
        return mc.verdict(TAG, f"simulation failed ({reason})", False, False)
    if beyond or phases or miscounted:
        figure += ", and the LINK registers disagree with the ports, the records or themselves"
    return mc.verdict(TAG, figure, worst["cycles"] <= TARGET_CYCLES and not (beyond or phases or miscounted), True)


def main():
    parser = argparse.ArgumentParser(description="Measure the linking time with the LINK registers.")
    parser.add_argument("--build", default=mc.environment_build())
    args = parser.parse_args()
    mc.main_wrapper(TAG, lambda: linking_time(args.build))


if __name__ == "__main__":
    main()
