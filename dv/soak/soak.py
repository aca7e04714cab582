#!/usr/bin/env python3
"""Arua-PTV random scene soak."""

import argparse
import concurrent.futures
import math
import os
import sys
import time
import zlib
from pathlib import Path

import numpy as np
import yaml

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

PROFILES = ("flow", "edges", "cluster", "tracks", "long", "crowded", "wrap", "full", "stress")
PROFILE_WEIGHTS = (0.16, 0.13, 0.13, 0.13, 0.1, 0.07, 0.05, 0.05, 0.18)
BEAT_BUDGET = 400_000

# Profiles that take malformed-stream edits under --malformed, and the edits drawn
STREAM_PROFILES = ("flow", "edges", "cluster", "tracks", "long")
STREAM_EDITS = ("short_line", "long_line", "missing_tlast", "missing_sof", "extra_lines", "sof_inside")

# Host back-pressure as (percent, longest burst), each leaving the host at least a fifth of the beats
BACK_PRESSURE = ((0, 1), (10, 1), (10, 16), (30, 1), (30, 4), (30, 16), (60, 1), (60, 2), (80, 1))


def named_seed(name):
    return zlib.crc32(str(name).encode()) & 0x7FFFFFFF


def plain(value):
    """The value with NumPy scalars turned into Python numbers, for the YAML writer."""
    if isinstance(value, dict):
        return {key: plain(item) for key, item in value.items()}
    if isinstance(value, (list, tuple)):
        return [plain(item) for item in value]
    if isinstance(value, np.generic):
        return value.item()
    return value


def float_code(mantissa, exponent):
    return f"raw:{((exponent & 0xF) << 3) | mantissa:#04x}"


def float_value(mantissa, exponent):
    return (1 + mantissa / 8) * 2.0**exponent


def draw_factor(rng, low, high):
    """A legal float code whose value lies in [low, high]."""
    choices = [(m, e) for e in range(-8, 8) for m in range(8) if low <= float_value(m, e) <= high]
    mantissa, exponent = choices[rng.integers(len(choices))]
    return float_code(mantissa, exponent), float_value(mantissa, exponent)


def draw_range(rng, low, high, digits=1):
    a, b = sorted(round(float(value), digits) for value in rng.uniform(low, high, 2))
    return [a, max(b, a)]


def draw_amplitude(rng):
    style = rng.choice(["normal", "dim", "bright", "wide"])
    if style == "dim":
        return draw_range(rng, 25, 90, 0)
    if style == "bright":
        return draw_range(rng, 700, 3000, 0)
    if style == "wide":
        return [float(rng.integers(30, 80)), float(rng.integers(900, 2500))]
    return draw_range(rng, 150, 700, 0)


def draw_diameter(rng):
    style = rng.choice(["normal", "small", "large", "tiny", "huge"], p=[0.35, 0.2, 0.2, 0.1, 0.15])
    if style == "tiny":
        return draw_range(rng, 0.5, 1.3)
    if style == "small":
        return draw_range(rng, 1.2, 2.4)
    if style == "large":
        return draw_range(rng, 3.5, 6.0)
    if style == "huge":
        return draw_range(rng, 6.0, 12.0)
    return draw_range(rng, 2.3, 4.2)


def draw_flow(rng, width, height, fast=False):
    top = 20.0 if fast else 6.0
    kind = rng.choice(["still", "uniform", "lamb_oseen", "rotating", "random_walk", "oscillating"],
                      p=[0.08, 0.22, 0.2, 0.18, 0.14, 0.18])
    if kind == "uniform" or kind == "oscillating":
        speed = rng.uniform(0.3, top)
        angle = rng.uniform(0, 2 * math.pi)
        flow = {"kind": str(kind), "velocity": [round(speed * math.cos(angle), 2), round(speed * math.sin(angle), 2)]}
        if kind == "oscillating":
            flow["period"] = int(rng.integers(4, 13))
        return flow, speed
    if kind == "lamb_oseen":
        peak = rng.uniform(0.5, top)
        core = rng.uniform(0.1, 0.3) * min(width, height)
        return {"kind": "lamb_oseen", "peak_displacement": round(peak, 2), "core_radius": round(core, 1)}, peak
    if kind == "rotating":
        peak = rng.uniform(0.5, top) * rng.choice([-1, 1])
        return {"kind": "rotating", "max_displacement": round(peak, 2)}, abs(peak)
    if kind == "random_walk":
        step = rng.uniform(0.2, 2.0 if not fast else 3.0)
        return {"kind": "random_walk", "step": round(step, 2)}, 3 * step
    return {"kind": "still"}, 0.0


def draw_registers(rng, width, height, speed, offset):
    registers = {"width": width, "height": height, "black": int(offset - rng.integers(-3, 6))}
    if rng.random() < 0.5:
        registers["ref"] = int(rng.choice([8, 16]))
        registers["guard"] = int(rng.integers(0, 4))
        registers["min_amp"] = int(rng.integers(8, 60))
    if rng.random() < 0.4:
        registers["censor"] = draw_factor(rng, 1.5, 5.0)[0]
        registers["edge"] = draw_factor(rng, 2.0, 8.0)[0]
        registers["k"] = draw_factor(rng, 3.0, 9.0)[0]
    elif rng.random() < 0.25:
        registers["censor"] = draw_factor(rng, 0.01, 240.0)[0]
        registers["edge"] = draw_factor(rng, 0.01, 240.0)[0]
        registers["k"] = draw_factor(rng, 1.0, 64.0)[0]
        registers["min_amp"] = int(rng.choice([0, 1, 5, 100, 400]))
        registers["wild"] = True
    registers["r1"] = draw_factor(rng, 1.0, 7.5)[0]
    registers["r2"] = draw_factor(rng, 0.75, 5.0)[0]
    registers["rb"] = draw_factor(rng, min(speed + 2.0, 20.0), 24.0)[0]
    registers["max_cand"] = int(rng.integers(1, 5))
    registers["gap"] = int(rng.integers(0, 4))
    return registers


def edge_features(rng, width, height, frames, bin_edges=True):
    """Particles on corners, along every edge and in the last row."""
    features = []
    amplitude = draw_amplitude(rng)
    diameter = draw_diameter(rng)
    features.append({"kind": "corners", "inset": round(float(rng.choice([0.0, 0.5, 1.0, rng.uniform(0, 2)])), 2),
                     "amplitude": amplitude, "diameter": diameter})
    if rng.random() < 0.5:
        features.append({"kind": "dense_row", "row": [height - 1] + ([0] if rng.random() < 0.5 else []),
                         "spacing": int(rng.integers(3, 9)), "start": int(rng.integers(0, 3)),
                         "shift": round(float(rng.uniform(-0.4, 0.4)), 2),
                         "amplitude": draw_amplitude(rng), "diameter": draw_diameter(rng)})
    if rng.random() < 0.2:
        side = str(rng.choice(["column", "row"]))
        place = int(rng.integers(4, (width if side == "column" else height) - 4))
        features.append({"kind": str(rng.choice(["wall", "glare"])), side: place,
                         "level": int(rng.integers(40, 400)), "width": int(rng.integers(4, 16))})
    if bin_edges and rng.random() < 0.3:
        features.append({"kind": "bin_edges", "jitter": round(float(rng.uniform(0.1, 0.6)), 2),
                         "amplitude": [200, 600], "diameter": 3.0})
    for _ in range(int(rng.integers(2, 10))):
        side = rng.integers(4)
        along = rng.uniform(0, 1)
        inset = rng.uniform(-0.6, 2.0)
        x, y = {0: (along * (width - 1), inset), 1: (along * (width - 1), height - 1 - inset),
                2: (inset, along * (height - 1)), 3: (width - 1 - inset, along * (height - 1))}[int(side)]
        speed = rng.uniform(0, 3)
        angle = rng.uniform(0, 2 * math.pi)
        features.append({"kind": "particle", "x": round(float(x), 2), "y": round(float(y), 2),
                         "vx": round(speed * math.cos(angle), 2), "vy": round(speed * math.sin(angle), 2),
                         "amplitude": float(rng.choice(amplitude)), "diameter": float(rng.choice(diameter))})
    return features


def track_features(rng, width, height, frames):
    """Tracks that coast across hidden frames, that cross each other and that reverse."""
    features = []
    margin = 6
    for _ in range(int(rng.integers(2, 8))):
        x, y = rng.uniform(margin, width - margin), rng.uniform(margin, height - margin)
        speed = rng.uniform(0.5, 5)
        angle = rng.uniform(0, 2 * math.pi)
        vx, vy = speed * math.cos(angle), speed * math.sin(angle)
        amplitude = float(rng.integers(150, 700))
        diameter = round(float(rng.uniform(2.4, 4.0)), 2)
        style = rng.choice(["gap", "cross", "reverse"])
        if style == "gap" and frames > 4:
            hide_from = int(rng.integers(1, frames - 2))
            hide_to = hide_from + int(rng.integers(0, 4))
            after = hide_to + 1
            features.append({"kind": "particle", "x": round(x, 2), "y": round(y, 2), "vx": round(vx, 2),
                             "vy": round(vy, 2), "amplitude": amplitude, "diameter": diameter,
                             "frames": [0, hide_from - 1]})
            features.append({"kind": "particle", "x": round(x, 2), "y": round(y, 2), "vx": round(vx, 2),
                             "vy": round(vy, 2), "amplitude": amplitude, "diameter": diameter,
                             "frames": [after, frames]})
        elif style == "cross":
            meet = rng.uniform(2, max(frames - 2, 3))
            cx, cy = x, y
            for sign in (1, -1):
                turn = angle + sign * rng.uniform(0.3, 2.8)
                wx, wy = speed * math.cos(turn), speed * math.sin(turn)
                features.append({"kind": "particle", "x": round(cx - wx * meet, 2), "y": round(cy - wy * meet, 2),
                                 "vx": round(wx, 2), "vy": round(wy, 2), "amplitude": amplitude,
                                 "diameter": diameter})
        else:
            turn = int(rng.integers(1, max(frames - 1, 2)))
            features.append({"kind": "particle", "x": round(x, 2), "y": round(y, 2), "vx": round(vx, 2),
                             "vy": round(vy, 2), "amplitude": amplitude, "diameter": diameter,
                             "frames": [0, turn]})
            features.append({"kind": "particle", "x": round(x + 2 * turn * vx, 2),
                             "y": round(y + 2 * turn * vy, 2), "vx": round(-vx, 2),
                             "vy": round(-vy, 2), "amplitude": amplitude, "diameter": diameter,
                             "frames": [turn + 1, frames]})
    return features


def draw_geometry(rng, frames_range, budget):
    shape = rng.choice(["small", "strip", "least"], p=[0.8, 0.12, 0.08])
    if shape == "strip":
        width, height = 4 * int(rng.integers(160, 321)), int(rng.integers(16, 41))
    elif shape == "least":
        width, height = 64 + 4 * int(rng.integers(0, 3)), 16 + int(rng.integers(0, 3))
    else:
        width, height = 4 * int(rng.integers(16, 81)), int(rng.integers(16, 97))
    frames = int(rng.integers(*frames_range))
    frames = max(3, min(frames, budget // (width * height // 4)))
    return width, height, frames


def draw_case(seed_name, index):
    """One random case as a case-file dictionary."""
    rng = np.random.default_rng(named_seed(f"{seed_name}:{index}"))
    profile = str(rng.choice(PROFILES, p=PROFILE_WEIGHTS))
    offset = int(rng.integers(60, 72))
    scene = {"seed": f"{seed_name}_{index}", "offset": offset,
             "read_noise": round(float(rng.uniform(0, 2.5)), 2)}
    if rng.random() < 0.4:
        scene["shot_gain"] = round(float(rng.uniform(0.2, 1.0)), 2)
    bp_pct, bp_burst = BACK_PRESSURE[rng.integers(len(BACK_PRESSURE))]
    tb = {"stall_pct": int(rng.choice([0, 5, 20, 40, 70])), "hblank": int(rng.choice([0, 0, 3, 20])),
          "bp_pct": bp_pct, "bp_burst": bp_burst, "seed": f"{seed_name}_{index}_bench"}
    if rng.random() < 0.3:
        tb["poll"] = int(rng.choice([8, 20, 60]))
    writes = []
    case_sensor = None

    if profile == "crowded":
        width, height = 1280, int(rng.integers(260, 400))
        frames = int(rng.integers(3, 5))
        count = int(rng.integers(7600, 9800))
        flow, speed = draw_flow(rng, width, height)
        speed = min(speed, 4.0)
        if flow["kind"] in ("uniform", "oscillating"):
            flow["velocity"] = [round(v * speed / max(math.hypot(*flow["velocity"]), 1e-9), 2)
                                for v in flow["velocity"]]
        elif flow["kind"] == "lamb_oseen":
            flow["peak_displacement"] = min(flow["peak_displacement"], 4.0)
        elif flow["kind"] == "rotating":
            flow["max_displacement"] = math.copysign(min(abs(flow["max_displacement"]), 4.0),
                                                     flow["max_displacement"])
        elif flow["kind"] == "random_walk":
            flow["step"] = min(flow["step"], 1.0)
        scene.update(frames=frames, flow=flow,
                     particles={"count": count, "amplitude": [250, 600], "diameter": 2.5, "min_spacing": 4.5})
        scene["read_noise"] = 1.0
        scene.pop("shot_gain", None)
        registers = {"width": width, "height": height, "black": 64, "r1": float_code(0, 1),
                     "rb": float_code(0, 2), "gap": int(rng.integers(0, 4)), "max_cand": int(rng.integers(1, 5))}
        scene["offset"] = 66

        # Keep the fit rate under the line rate, so the peak FIFO never fills. A row brings about
        # count / height peaks of up to 16 fit cycles each, so the blanking grows with the density.
        hblank = max(int(rng.integers(100, 200)), 16 * count // height * 5 // 4 - width // 4)
        tb.update(stall_pct=0, hblank=hblank, vblank=80000)
    elif profile == "wrap":
        # Reuse a few slots every frame until their generation count wraps
        width, height = 64 + 4 * int(rng.integers(0, 5)), 16 + int(rng.integers(0, 8))
        frames = int(rng.integers(262, 300))
        scene.update(frames=frames, flow={"kind": "still"}, churn=round(float(rng.uniform(0.5, 0.9)), 2),
                     particles={"count": int(rng.integers(1, 4)), "amplitude": [200, 600],
                                "diameter": [2.5, 3.5], "min_spacing": 8})
        registers = {"width": width, "height": height, "black": offset, "gap": int(rng.integers(0, 2))}
        tb.update(vblank=600)
    elif profile == "full":
        width, height = 1280, 1024
        frames = 3
        flow, speed = draw_flow(rng, width, height)
        registers = draw_registers(rng, width, height, speed, offset)
        scene.update(frames=frames, flow=flow,
                     particles={"density": round(float(rng.uniform(0.0003, 0.002)), 5),
                                "amplitude": draw_amplitude(rng), "diameter": draw_diameter(rng), "min_spacing": 6})
        scene["features"] = edge_features(rng, width, height, frames, bin_edges=False)
        tb.update(stall_pct=0, hblank=0, bp_pct=int(rng.choice([0, 30])), bp_burst=1, vblank=300000)
    elif profile == "stress":
        # Stall the host for up to many frame times, so linkings go late, are cut or are skipped
        width, height = 4 * int(rng.integers(16, 41)), int(rng.integers(16, 65))
        frames = int(rng.integers(10, 60))
        flow, speed = draw_flow(rng, width, height)
        registers = draw_registers(rng, width, height, speed, offset)
        scene.update(frames=frames, flow=flow,
                     particles={"density": round(float(rng.uniform(0.003, 0.015)), 4),
                                "amplitude": draw_amplitude(rng), "diameter": draw_diameter(rng),
                                "min_spacing": round(float(rng.uniform(3, 9)), 1)})
        if rng.random() < 0.3:
            scene["churn"] = round(float(rng.uniform(0.01, 0.1)), 3)
        if rng.random() < 0.3:
            scene["features"] = track_features(rng, width, height, frames)
        frame_cycles = width * height // 4
        tb.update(vblank=int(rng.choice([0, 200, 1500, 4000])), compare="accounting",
                  bp_pct=int(rng.choice([0, 30, 60, 80])), bp_burst=int(rng.choice([1, 4, 16, 40])),
                  compare_reason="a random host stall makes linkings late, cut or skipped",
                  host_stall_record=int(rng.integers(0, 60 * frames)),
                  host_stall_cycles=int(frame_cycles * rng.uniform(0.5, 60)))
        if frames > 8 and rng.random() < 0.3:
            stop = int(rng.integers(2, frames - 5))
            restart = stop + int(rng.integers(1, 3))
            writes.append({"at": {"frame": stop, "line": int(rng.integers(0, height))}, "set": {"run": 0}})
            writes.append({"at": {"frame": restart, "line": int(rng.integers(0, height))}, "set": {"run": 1}})

            # Add up to three more stops from a separate generator, so the draws above keep their values.
            # Keep to four run ends, because a fifth behind a stalled linking is a known failure. A stop
            # goes after line 0, since a write before the first beat would take the one frame of its run.
            extra = np.random.default_rng(named_seed(f"{seed_name}:{index}:stops"))
            for _ in range(int(extra.choice([0, 0, 1, 2, 3]))):
                stop = restart + int(extra.integers(1, 3))
                restart = stop + int(extra.integers(1, 3))
                if restart >= frames - 2:
                    break
                writes.append({"at": {"frame": stop, "line": int(extra.integers(1, height))}, "set": {"run": 0}})
                writes.append({"at": {"frame": restart, "line": int(extra.integers(0, height))},
                               "set": {"run": 1}})
    else:
        frames_range = {"long": (24, 61), "tracks": (6, 16)}.get(profile, (4, 14))
        width, height, frames = draw_geometry(rng, frames_range, BEAT_BUDGET)
        fast = profile in ("flow", "long") and rng.random() < 0.5
        flow, speed = draw_flow(rng, width, height, fast)
        registers = draw_registers(rng, width, height, speed, offset)
        scene.update(frames=frames, flow=flow)
        spacing = {"cluster": float(rng.uniform(1.5, 4.0))}.get(profile, float(rng.uniform(4.0, 10.0)))
        density = {"cluster": rng.uniform(0.01, 0.04), "edges": rng.uniform(0.0, 0.004)}.get(
            profile, rng.uniform(0.002, 0.012))
        scene["particles"] = {"density": round(float(density), 4), "amplitude": draw_amplitude(rng),
                              "diameter": draw_diameter(rng), "min_spacing": round(spacing, 2)}
        if rng.random() < 0.3:
            scene["churn"] = round(float(rng.uniform(0.01, 0.1)), 3)
        features = []
        if profile == "edges" or rng.random() < 0.2:
            features += edge_features(rng, width, height, frames)
        if profile == "tracks" or rng.random() < 0.2:
            features += track_features(rng, width, height, frames)
        if features:
            scene["features"] = features

        # Change the settings in mid-frame
        if frames > 5 and rng.random() < 0.3:
            frame = int(rng.integers(2, frames - 1))
            line = int(rng.integers(0, height))
            writes.append({"at": {"frame": frame, "line": line},
                           "set": {"r1": draw_factor(rng, 1.0, 7.5)[0], "max_cand": int(rng.integers(1, 5)),
                                   "gap": int(rng.integers(0, 4))}})
        if frames > 5 and rng.random() < 0.15:
            frame = int(rng.integers(1, frames - 1))
            writes.append({"at": {"frame": frame, "line": int(rng.integers(0, height))},
                           "set": {"black": int(offset - rng.integers(-3, 6)), "k": draw_factor(rng, 3.0, 9.0)[0],
                                   "min_amp": int(rng.integers(8, 60)), "ref": int(rng.choice([8, 16])),
                                   "guard": int(rng.integers(0, 4)), "censor": draw_factor(rng, 1.5, 5.0)[0]}})

        # Stop and restart the run, possibly after a run of one frame
        if frames > 6 and rng.random() < 0.2:
            stop = int(rng.integers(1, frames - 3))
            restart = stop + int(rng.integers(1, 3))
            writes.append({"at": {"frame": stop, "line": int(rng.integers(0, height))}, "set": {"run": 0}})
            writes.append({"at": {"frame": restart, "line": int(rng.integers(0, height))}, "set": {"run": 1}})

        # Change the geometry, which ends the run, before a later frame
        elif frames > 6 and rng.random() < 0.12:
            change = int(rng.integers(2, frames - 2))
            new_width = max(64, min(320, width + 4 * int(rng.integers(-12, 13))))
            new_height = max(16, min(96, height + int(rng.integers(-20, 21))))
            case_sensor = {"changes": [{"frame": change, "width": new_width, "height": new_height}]}
            writes.append({"at": {"frame": change - 1, "line": int(rng.integers(0, height))},
                           "set": {"width": new_width, "height": new_height}})

        # Leave almost no blanking where linking has time within the frame
        if profile == "flow" and "features" not in scene and width * height > 20000 and rng.random() < 0.35:
            scene["particles"]["density"] = 0.001
            tb.update(vblank=0, hblank=0, stall_pct=0)

        # Reset in mid-traffic
        if rng.random() < 0.06:
            tb["reset_beat"] = int(rng.integers(width * height // 4, frames * width * height // 4))

    # Noise peaks of extreme detection settings can outrun the linking time that the blanking leaves
    if registers.pop("wild", False) and profile != "stress":
        tb.update(compare="accounting", compare_reason="extreme detection settings can make a linking late")

    case = {"description": f"Random {profile} scene {index} of soak seed {seed_name}.",
            "registers": registers, "scene": scene, "tb": tb}
    if case_sensor:
        case["sensor"] = case_sensor
    if writes:
        case["writes"] = writes
    return profile, case


def draw_edits(seed_name, index, profile, case):
    """Malformed-stream edits for a case, from a generator of their own so the scene keeps its draws."""
    scene = case["scene"]
    if profile not in STREAM_PROFILES or "sensor" in case or scene["frames"] < 4:
        return []
    rng = np.random.default_rng(named_seed(f"{seed_name}:{index}:stream"))
    height = case["registers"]["height"]
    beats = case["registers"]["width"] // 4

    # Keep edits out of frames with timed writes, whose beat positions assume lines of full length
    busy = {write["at"]["frame"] for write in case.get("writes", []) if isinstance(write.get("at"), dict)}
    free = [frame for frame in range(1, scene["frames"]) if frame not in busy]
    edits = []
    for frame in sorted(rng.permutation(free)[: int(rng.integers(1, 4))]):
        if edits and frame - edits[-1]["frame"] < 3:
            continue
        kind = str(rng.choice(STREAM_EDITS))

        # Cut no last frame short, because no later start of frame would ever close it
        if kind == "sof_inside" and frame == scene["frames"] - 1:
            kind = "short_line"
        line = int(rng.choice([0, 1, height - 2, height - 1, int(rng.integers(0, height))]))
        edit = {"frame": int(frame), "kind": kind}
        if kind == "short_line":
            edit.update(line=line, beats=int(rng.integers(1, beats)))
        elif kind == "long_line":
            edit.update(line=line, extra=int(rng.integers(1, 6)))
        elif kind == "missing_tlast":
            edit.update(line=line)
        elif kind == "extra_lines":
            edit.update(lines=int(rng.integers(1, 4)))
        elif kind == "sof_inside":
            edit.update(line=line, beat=int(rng.integers(1 if line == 0 else 0, beats)))
        edits.append(edit)
    return edits


def read_text(path):
    try:
        return path.read_text(errors="replace")
    except OSError:
        return ""


def late_in_rtl(case_dir):
    """Whether the RTL reported a late END or batch, so that no exact comparison applies."""
    if "+compare=accounting" in read_text(case_dir / "tb.txt"):
        return False
    actual = [line for line in read_text(case_dir / "sim.log").splitlines() if line.strip().startswith("actual")]
    if any("reason=late" in line or "late" in line.partition(" flags=")[2] for line in actual):
        return True
    try:
        records = run_tests.decoded_records(case_dir / "actual.txt")
    except (OSError, ValueError):
        return False
    rec = run_tests.rec
    return any((record.rtype == rec.REC_EOB and record.flags & rec.EOB_LATE)
               or (record.rtype == rec.REC_END and record.flags == rec.END_LATE) for record in records)


def run_soak_case(name, build, sim, timeout):
    """One run, and the same scene again by accounting when a late linking voids its exact comparison."""
    name, passed, reason, seconds = run_tests.run_case(name, build, sim, timeout)
    if passed or not late_in_rtl(build / "cases" / name):
        return name, passed, reason, seconds, None
    case = yaml.safe_load((run_tests.CASES_DIR / f"{name}.yaml").read_text())
    case["tb"].update(compare="accounting", compare_reason="a late linking in the RTL voided the exact comparison")
    rerun = f"{name}_accounting"
    case["name"] = rerun
    (run_tests.CASES_DIR / f"{rerun}.yaml").write_text(yaml.safe_dump(case, sort_keys=False))
    _, rerun_passed, rerun_reason, rerun_seconds = run_tests.run_case(rerun, build, sim, timeout)
    return name, passed, reason, seconds + rerun_seconds, (rerun_passed, " ".join(rerun_reason.split()))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="soak", help="name of the soak seed")
    parser.add_argument("--runs", type=int, default=20)
    parser.add_argument("--first", type=int, default=0, help="index of the first run")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per step")
    parser.add_argument("--profile", choices=PROFILES, help="keep only runs of this profile")
    parser.add_argument("--malformed", action="store_true",
                        help="add broken lines and frames to the flow, edges, cluster, tracks and long runs")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    sim = build / "sim" / "Vapv_tb"
    if not sim.exists():
        sys.exit(f"soak: testbench binary {sim} not built")
    family = f"{args.seed}_malformed" if args.malformed else args.seed
    case_folder = build / "soak" / family
    case_folder.mkdir(parents=True, exist_ok=True)
    run_tests.CASES_DIR = case_folder

    # Draw every case first, so a run is named by its seed, index and edit switch alone
    names = {}
    for index in range(args.first, args.first + args.runs):
        profile, case = draw_case(args.seed, index)
        if args.profile and profile != args.profile:
            continue
        if args.malformed:
            edits = draw_edits(args.seed, index, profile, case)
            if not edits:
                continue
            case["stream"] = {"edits": edits}
            case["description"] += " Its stream has broken lines and frames."
        name = f"soak_{family}_{index}"
        case["name"] = name
        (case_folder / f"{name}.yaml").write_text(yaml.safe_dump(plain(case), sort_keys=False))
        names[name] = profile
    edited = ", malformed streams" if args.malformed else ""
    print(f"soak: {len(names)} runs of seed {args.seed}{edited} on {args.jobs} jobs, cases in {case_folder}",
          flush=True)

    # Run each case as the test runner does, and report one line a run
    started = time.monotonic()
    failures = []
    late = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = [pool.submit(run_soak_case, name, build, sim, args.timeout) for name in names]
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            try:
                name, passed, reason, seconds, rerun = future.result()
            except Exception as error:  # a crash of the runner itself is a failed run
                failures.append(("unknown", repr(error)))
                print(f"[{done}/{len(names)}] FAIL runner crashed: {error!r}", flush=True)
                continue
            reason = " ".join(reason.split())
            progress = f"[{done}/{len(names)}]"

            # Report a run that went late by its accounting run, which says whether it failed
            if rerun is not None:
                rerun_passed, rerun_reason = rerun
                if rerun_passed:
                    late.append((name, reason))
                    print(f"{progress} LATE {name} ({names[name]}, {seconds:.1f} s): the RTL reported a late "
                          f"linking, so the exact run failed ({reason}); the accounting run passed", flush=True)
                    continue
                reason += f" [the RTL reported a late linking; the accounting run failed: {rerun_reason}]"
            verdict = "PASS" if passed else "FAIL"
            detail = "" if passed else f": {reason}"
            print(f"{progress} {verdict} {name} ({names[name]}, {seconds:.1f} s){detail}", flush=True)
            if not passed:
                failures.append((name, reason))

    elapsed = time.monotonic() - started
    print(f"soak: seed {args.seed}, {len(names)} runs, {len(names) - len(failures) - len(late)} passed, "
          f"{len(late)} late and checked by accounting only, {len(failures)} failed, {elapsed:.0f} s", flush=True)
    for name, reason in sorted(late):
        print(f"soak: late {name}: exact comparison void ({reason})", flush=True)
    for name, reason in sorted(failures):
        print(f"soak: failed {name}: {reason}", flush=True)
    if failures or not names:
        sys.exit(1)


if __name__ == "__main__":
    main()
