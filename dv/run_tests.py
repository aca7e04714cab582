#!/usr/bin/env python3
"""Arua-PTV top-level test runner."""

import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CASES_DIR = ROOT / "dv" / "tests" / "cases"
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
SCENE = ROOT / "dv" / "scene" / "apv_scene.py"
MODEL = ROOT / "dv" / "model" / "apv_model.py"
STAT_CLEAR = 0x28
STAT_REGISTERS = (
    (0x40, "STAT_FRAMES"),
    (0x44, "STAT_PEAKS"),
    (0x48, "STAT_TRACKS"),
    (0x4C, "STAT_BORN"),
    (0x50, "STAT_ENDED"),
    (0x54, "STAT_DROP_FIFO"),
    (0x58, "STAT_DROP_CAP"),
    (0x5C, "STAT_DROP_LINK"),
    (0x60, "STAT_DROP_TABLE"),
    (0x64, "STAT_LATE"),
    (0x6C, "STAT_DROP_LATE"),
)
KNOBS = ("stall_pct", "hblank", "vblank", "bp_pct", "bp_burst", "seed", "max_cycles", "drain",
         "reset_beat", "reset_record", "poll", "compare", "batches", "first_cycle",
         "host_stall_record", "host_stall_cycles", "check_peaks")
COMPARE_MODES = ("exact", "accounting")
TIMING_FREE = ("STAT_FRAMES", "STAT_PEAKS")


def load_known_failures():
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{KNOWN_FAILURES.name} line {number}: a known failure needs a reason")
        known[name] = reason.strip()
    return known


def run_step(command, log_path, timeout, cwd):
    with open(log_path, "w") as log:
        log.write(" ".join(str(part) for part in command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return f"timed out after {timeout} s"
    return None if result.returncode == 0 else f"exit code {result.returncode}"


def last_lines(path, count):
    if not path.exists():
        return []
    return path.read_text(errors="replace").splitlines()[-count:]


def read_knobs(case_dir):
    knobs = {}
    path = case_dir / "tb.txt"
    if not path.exists():
        raise ValueError("tb.txt missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        name, equals, value = line.lstrip("+").partition("=")
        if name == "compare" and value in COMPARE_MODES:
            knobs[name] = value
            continue
        if not line.startswith("+") or not equals or name not in KNOBS or not value.isdigit():
            raise ValueError(f"tb.txt line {number} unparsed: {line}")
        knobs[name] = int(value)
    return knobs


def write_reset_case(case_dir, reset_beat):
    """Cut the case at the reset: writes made so far are repeated, then the beats go on."""
    after = case_dir / "after_reset"
    after.mkdir()
    lines = (case_dir / "beats.txt").read_text().splitlines(keepends=True)
    beats = [line for line in lines if line.strip()]
    (after / "beats.txt").write_text("".join(beats[reset_beat:]))
    writes = []
    for line in (case_dir / "regs.txt").read_text().splitlines():
        if line.strip():
            beat, addr, data = line.split()
            writes.append(f"{max(int(beat) - reset_beat, 0)} {addr} {data}\n")
    (after / "regs.txt").write_text("".join(writes))
    return after


def write_peaks(model_dir, path):
    """Peaks the model detected in each frame, for the accounting check of the testbench."""
    frames = json.loads((model_dir / "model.json").read_text())["frames"]
    path.write_text("".join(f"{frame['number']} {len(frame['peaks'])}\n" for frame in frames))


def write_stat_expectations(model_dir, case_dir, timing_free=False, numbering_free=False):
    """Counters the testbench reads back at the end, from the model's own counts."""
    path = case_dir / "stat_expected.txt"
    for line in (model_dir / "regs.txt").read_text().splitlines():
        if line.strip() and int(line.split()[1], 16) == STAT_CLEAR:
            path.write_text("# STAT_CLEAR is written, so the counters are not compared\n")
            return
    model = json.loads((model_dir / "model.json").read_text())
    frames = model["frames"]
    stats = model["stats"]
    batches = model["batches"]
    values = {
        "STAT_FRAMES": len(frames),
        "STAT_PEAKS": sum(len(frame["peaks"]) for frame in frames),
        "STAT_TRACKS": batches[-1]["live_tracks"] if batches else 0,
        "STAT_BORN": stats["born"],
        "STAT_ENDED": stats["ended"],
        "STAT_DROP_FIFO": sum(frame["fifo_drops"] for frame in frames),
        "STAT_DROP_CAP": sum(frame["cap_drops"] for frame in frames),
        "STAT_DROP_LINK": stats["drop_link"],
        "STAT_DROP_TABLE": stats["drop_table"],
        "STAT_LATE": 0,
        "STAT_DROP_LATE": 0,
    }
    if numbering_free:
        path.write_text("# frame numbers depend on timing, so no counter is compared with the model\n")
        return
    registers = [(addr, name) for addr, name in STAT_REGISTERS if not timing_free or name in TIMING_FREE]
    path.write_text("".join(f"{addr:02x} {values[name]} {name}\n" for addr, name in registers))


def run_case(name, build, sim, timeout):
    start = time.monotonic()
    case_dir = build / "cases" / name
    shutil.rmtree(case_dir, ignore_errors=True)
    case_dir.mkdir(parents=True)

    def outcome(passed, reason):
        return name, passed, reason, time.monotonic() - start

    # Generate the scene and the expected records
    steps = (
        ("scene", [sys.executable, SCENE, "--case", CASES_DIR / f"{name}.yaml", "--out", case_dir]),
        ("model", [sys.executable, MODEL, "--case-dir", case_dir]),
    )
    for step, command in steps:
        log = case_dir / f"{step}.log"
        error = run_step(command, log, timeout, ROOT)
        if error:
            detail = "; ".join(last_lines(log, 3))
            return outcome(False, f"{step} {error}: {detail}")

    # Expect a fresh start after a reset in mid-traffic
    try:
        knobs = read_knobs(case_dir)
    except ValueError as error:
        return outcome(False, str(error))
    model_dir = case_dir
    if "reset_beat" in knobs:
        model_dir = write_reset_case(case_dir, knobs["reset_beat"])
        log = case_dir / "model_after_reset.log"
        error = run_step([sys.executable, MODEL, "--case-dir", model_dir], log, timeout, ROOT)
        if error:
            return outcome(False, f"model after reset {error}: {'; '.join(last_lines(log, 3))}")
        shutil.copy(model_dir / "expected.txt", case_dir / "expected_after_reset.txt")
        write_peaks(model_dir, case_dir / "peaks_after_reset.txt")
    try:
        write_peaks(case_dir, case_dir / "peaks.txt")
        write_stat_expectations(model_dir, case_dir, knobs.get("compare") == "accounting",
                                knobs.get("check_peaks", 1) == 0)
    except (KeyError, ValueError, IndexError) as error:
        return outcome(False, f"model.json has no usable counts: {error!r}")

    # Simulate with the knobs of the scene
    if not sim.exists():
        return outcome(False, f"testbench binary {sim} not built")
    command = [sim, f"+case_dir={case_dir}", f"+case={name}",
               *(f"+{knob}={value}" for knob, value in knobs.items()),
               "+verilator+rand+reset+2", f"+verilator+seed+{max(knobs.get('seed', 1), 1)}",
               f"+dump_records={case_dir / 'actual.txt'}"]
    log = case_dir / "sim.log"
    error = run_step(command, log, timeout, case_dir)
    lines = last_lines(log, 200)
    if not error and any(line.startswith(f"PASS {name}") for line in lines):
        return outcome(True, "")
    for line in lines:
        if line.startswith(f"FAIL {name}"):
            return outcome(False, line.partition(": ")[2] or line)
    errors = [line for line in lines if "%Error" in line or "%Fatal" in line]
    if errors:
        return outcome(False, errors[0].strip())
    return outcome(False, error or "no PASS line from the testbench")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to run, all by default")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per step")
    args = parser.parse_args()

    build = Path(args.build)
    if not build.is_absolute():
        build = ROOT / build
    build.mkdir(parents=True, exist_ok=True)
    summary = build / "run_tests.summary"
    summary.unlink(missing_ok=True)
    sim = build / "sim" / "Vapv_tb"
    known = load_known_failures()

    available = sorted(path.stem for path in CASES_DIR.glob("*.yaml"))
    names = args.names or available
    unknown = [name for name in names if name not in available]
    names = [name for name in names if name in available]
    for name in unknown:
        print(f"FAIL {name}: no case file {name}.yaml in {CASES_DIR.relative_to(ROOT)}", flush=True)

    print(f"running {len(names)} cases on {args.jobs} jobs, logs in {build / 'cases'}", flush=True)
    passed = 0
    failed = len(unknown)
    expected_failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = [pool.submit(run_case, name, build, sim, args.timeout) for name in names]
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            name, ok, reason, seconds = future.result()
            progress = f"[{done}/{len(names)}]"
            if ok:
                passed += 1
                note = "  (listed as a known failure, remove it)" if name in known else ""
                print(f"{progress} PASS {name} ({seconds:.1f} s){note}", flush=True)
            elif name in known:
                expected_failures.append(name)
                print(f"{progress} KNOWN {name}: {reason} ({seconds:.1f} s)", flush=True)
            else:
                failed += 1
                print(f"{progress} FAIL {name}: {reason} ({seconds:.1f} s)", flush=True)

    for name in sorted(expected_failures):
        print(f"known failure {name}: {known[name]}")
    closing = f"{passed} passed, {failed} failed"
    print(closing, flush=True)
    summary.write_text(closing + "\n")
    if failed or passed + len(expected_failures) == 0:
        sys.exit(1)


if __name__ == "__main__":
    main()
