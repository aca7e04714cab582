#!/usr/bin/env python3
"""Arua-PTV top-level test runner."""

import argparse
import concurrent.futures
import contextlib
import fcntl
import hashlib
import json
import operator
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import apv_records as rec  # noqa: E402

sys.path.insert(0, str(ROOT / "dv"))

from job_slots import JobSlots  # noqa: E402

CASES_DIR = ROOT / "dv" / "tests" / "cases"
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
SCENE = ROOT / "dv" / "scene" / "apv_scene.py"
MODEL = ROOT / "dv" / "model" / "apv_model.py"
GENERATORS = sorted([*(ROOT / "dv" / "scene").glob("*.py"), *(ROOT / "dv" / "model").glob("*.py"),
                     Path(__file__).resolve()])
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
    (0x68, "STAT_INPUT_ERR"),
    (0x6C, "STAT_DROP_LATE"),
    (0x88, "STAT_ACCT_LOST"),
)
KNOBS = ("stall_pct", "hblank", "vblank", "bp_pct", "bp_burst", "seed", "max_cycles", "drain",
         "reset_beat", "reset_record", "poll", "compare", "batches", "first_cycle",
         "host_stall_record", "host_stall_cycles", "host_hold_after_stream", "check_peaks",
         "expect_acct_lost", "expect_late_recovery")
COMPARE_MODES = ("exact", "accounting")
TIMING_FREE = ("STAT_FRAMES", "STAT_PEAKS", "STAT_INPUT_ERR")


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
        if name == "pauses" and re.fullmatch(r"\d+:\d+(,\d+:\d+)*", value):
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
        "STAT_INPUT_ERR": model["input_errors"],
        "STAT_DROP_LATE": 0,
        "STAT_ACCT_LOST": stats.get("acct_lost", 0),
    }
    if numbering_free:
        path.write_text("# frame numbers depend on timing, so no counter is compared with the model\n"
                        f"# model {len(frames)} frames {model['input_errors']} input errors\n")
        return
    registers = [(addr, name) for addr, name in STAT_REGISTERS if not timing_free or name in TIMING_FREE]
    path.write_text("".join(f"{addr:02x} {values[name]} {name}\n" for addr, name in registers))


RECORD_TYPES = {"TRK": rec.REC_TRK, "NEW": rec.REC_NEW, "END": rec.REC_END, "EOB": rec.REC_EOB}
END_REASONS = {"lost": rec.END_LOST, "late": rec.END_LATE, "stop": rec.END_STOP}
EOB_BITS = {"late": rec.EOB_LATE, "skipped": rec.EOB_SKIPPED, "stop": rec.EOB_STOP, "counts_lost": rec.EOB_COUNTS_LOST}
EOB_FIELDS = ("trk", "new", "end", "stored", "link_drops", "detect_drops", "live")
COMPARISON = re.compile(r"^\s*(==|>=|<=|>|<|!=)?\s*(-?\d+)\s*$")
OPERATORS = {"==": operator.eq, ">=": operator.ge, "<=": operator.le, ">": operator.gt, "<": operator.lt,
             "!=": operator.ne}


def satisfies(value, wanted):
    match = COMPARISON.match(str(wanted))
    if not match:
        raise ValueError(f"expectation value {wanted!r} unparsed")
    return OPERATORS[match.group(1) or "=="](value, int(match.group(2)))


def decoded_records(path):
    """Records of a stream, each with the live track count after it."""
    records = []
    live = set()
    for beat0, beat1 in rec.read_records(path):
        record = rec.decode(beat0, beat1)
        if record.rtype == rec.REC_NEW:
            live.add(record.track_id)
        elif record.rtype == rec.REC_END:
            live.discard(record.track_id)
        record.live = len(live)
        records.append(record)
    return records


def record_matches(record, item, tracks):
    if record.rtype != RECORD_TYPES[item["record"]]:
        return False
    if "frame" in item and record.frame != int(item["frame"]):
        return False
    if "track" in item and item["track"] in tracks and record.track_id != tracks[item["track"]]:
        return False
    return True


def record_holds(record, item):
    """Whether a selected record has every field the expectation names."""
    if "at" in item:
        reach = float(item.get("within", 0.5))
        if abs(record.x / 32 - float(item["at"][0])) > reach or abs(record.y / 32 - float(item["at"][1])) > reach:
            return False
    if "reason" in item and record.flags != END_REASONS[item["reason"]]:
        return False
    if "age" in item and not satisfies(record.age, item["age"]):
        return False
    if "slot" in item and not satisfies(record.slot, item["slot"]):
        return False
    for name, bit in EOB_BITS.items():
        if name in item and bool(record.flags & bit) != bool(item[name]):
            return False
    return all(satisfies(getattr(record, field), item[field]) for field in EOB_FIELDS if field in item)


def check_expectations(case_file, records_path):
    """The records a case is written to produce, from its expect list; returns the first one missing."""
    items = yaml.safe_load(case_file.read_text()).get("expect", [])
    if not items:
        return None
    records = decoded_records(records_path)
    tracks = {}
    for number, item in enumerate(items, 1):
        if item.get("record") not in RECORD_TYPES:
            return f"expectation {number} names no record type: {item}"
        selected = [record for record in records if record_matches(record, item, tracks)]
        if item.get("every"):
            if not selected:
                return f"expectation {number} selects no record: {item}"
            failing = [record for record in selected if not record_holds(record, item)]
            if failing:
                return f"expectation {number} {item} fails on {rec.format_record(failing[0])}"
            continue
        found = [record for record in selected if record_holds(record, item)]
        if "count" in item:
            if not satisfies(len(found), item["count"]):
                return f"expectation {number} {item} holds for {len(found)} records, expected {item['count']}"
            if not found:
                continue
        if not found:
            return f"expectation {number} {item} holds for no record"
        if "track" in item:
            tracks.setdefault(item["track"], found[0].track_id)
    return None


def input_key(case_file):
    """Digest of a case file and of every script that turns it into inputs."""
    digest = hashlib.sha256(case_file.read_bytes())
    for path in GENERATORS:
        digest.update(path.read_bytes())
    return digest.hexdigest()


def prepare_case(name, case_dir, timeout, slots=None):
    """Write the scene, the expected records and the counter expectations of a case.

    The builds share one set of inputs. A folder is used again only while its key matches the
    case file and the scripts, and a lock keeps two runners from writing it at once. A runner
    waits for the lock without a job slot and takes one only to write the inputs.
    """
    case_file = CASES_DIR / f"{name}.yaml"
    key = input_key(case_file)
    stamp = case_dir / "inputs.key"
    case_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(case_dir.parent / f".{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == key:
            return None
        with slots.held() if slots else contextlib.nullcontext():
            return write_inputs(case_dir, case_file, key, timeout)


def write_inputs(case_dir, case_file, key, timeout):
    """Generate the inputs of one case, and mark them with their key once they are complete."""
    shutil.rmtree(case_dir, ignore_errors=True)
    case_dir.mkdir(parents=True)

    # Generate the scene and the expected records
    steps = (
        ("scene", [sys.executable, SCENE, "--case", case_file, "--out", case_dir]),
        ("model", [sys.executable, MODEL, "--case-dir", case_dir]),
    )
    for step, command in steps:
        log = case_dir / f"{step}.log"
        error = run_step(command, log, timeout, ROOT)
        if error:
            return f"{step} {error}: {'; '.join(last_lines(log, 3))}"

    # Expect a fresh start after a reset in mid-traffic
    try:
        knobs = read_knobs(case_dir)
    except ValueError as error:
        return str(error)
    model_dir = case_dir
    if "reset_beat" in knobs:
        model_dir = write_reset_case(case_dir, knobs["reset_beat"])
        log = case_dir / "model_after_reset.log"
        error = run_step([sys.executable, MODEL, "--case-dir", model_dir], log, timeout, ROOT)
        if error:
            return f"model after reset {error}: {'; '.join(last_lines(log, 3))}"
        shutil.copy(model_dir / "expected.txt", case_dir / "expected_after_reset.txt")
        write_peaks(model_dir, case_dir / "peaks_after_reset.txt")
    try:
        write_peaks(case_dir, case_dir / "peaks.txt")
        write_stat_expectations(model_dir, case_dir, knobs.get("compare") == "accounting",
                                knobs.get("check_peaks", 1) == 0)
    except (KeyError, ValueError, IndexError) as error:
        return f"model.json has no usable counts: {error!r}"
    (case_dir / "inputs.key").write_text(key)
    return None


def run_case(name, build, sim, timeout, inputs=None, slots=None):
    start = time.monotonic()
    input_dir = (inputs or build / "cases") / name
    case_dir = build / "cases" / name

    def outcome(passed, reason):
        return name, passed, reason, time.monotonic() - start

    # Prepare the inputs, or take them from a run on another build
    error = prepare_case(name, input_dir, timeout, slots)
    if error:
        return outcome(False, error)
    case_dir.mkdir(parents=True, exist_ok=True)
    for output in ("actual.txt", "sim.log", "coverage.dat"):
        (case_dir / output).unlink(missing_ok=True)
    knobs = read_knobs(input_dir)
    model_dir = input_dir / "after_reset" if "reset_beat" in knobs else input_dir

    # Check that the scene produces the records it was written for
    exact = knobs.get("compare", "exact") == "exact"
    case_file = CASES_DIR / f"{name}.yaml"
    if exact:
        try:
            missing = check_expectations(case_file, model_dir / "expected.txt")
        except (KeyError, ValueError, TypeError) as error:
            return outcome(False, f"expectations unreadable: {error!r}")
        if missing:
            return outcome(False, f"model records miss the scene's intent, {missing}")

    # Simulate with the knobs of the scene
    if not sim.exists():
        return outcome(False, f"testbench binary {sim} not built")
    command = [sim, f"+case_dir={input_dir}", f"+case={name}",
               *(f"+{knob}={value}" for knob, value in knobs.items()),
               "+verilator+rand+reset+2", f"+verilator+seed+{max(knobs.get('seed', 1), 1)}",
               f"+dump_records={case_dir / 'actual.txt'}"]
    log = case_dir / "sim.log"
    with slots.held() if slots else contextlib.nullcontext():
        error = run_step(command, log, timeout, case_dir)
    lines = last_lines(log, 200)
    if not error and any(line.startswith(f"PASS {name}") for line in lines):
        if exact:
            return outcome(True, "")
        try:
            missing = check_expectations(case_file, case_dir / "actual.txt")
        except (KeyError, ValueError, TypeError, OSError) as error:
            return outcome(False, f"expectations not checked on the records: {error!r}")
        return outcome(not missing, f"RTL records miss the scene's intent, {missing}" if missing else "")
    for line in lines:
        if line.startswith(f"FAIL {name}"):
            return outcome(False, line.partition(": ")[2] or line)
    errors = [line for line in lines if "%Error" in line or "%Fatal" in line]
    if errors:
        return outcome(False, errors[0].strip())
    return outcome(False, error or "no PASS line from the testbench")


def expected_cycles(name):
    """Rough length of a case from its geometry, frames and blanking, to start long cases first."""
    try:
        case = yaml.safe_load((CASES_DIR / f"{name}.yaml").read_text())
        registers = case.get("registers") or {}
        knobs = case.get("tb") or {}
        frames = (case.get("scene") or {}).get("frames", 1)
        line = registers.get("width", 1280) / 4 + knobs.get("hblank", 0)
        return frames * (line * registers.get("height", 1024) + knobs.get("vblank", 0))
    except (OSError, AttributeError, TypeError, yaml.YAMLError):
        return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to run, all by default")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per step")
    parser.add_argument("--inputs", help="folder of case inputs shared with other builds, "
                        "<build>/cases by default")
    parser.add_argument("--label", default="", help="prefix of the progress lines")
    args = parser.parse_args()

    build = Path(args.build)
    if not build.is_absolute():
        build = ROOT / build
    build.mkdir(parents=True, exist_ok=True)
    summary = build / "run_tests.summary"
    summary.unlink(missing_ok=True)
    sim = build / "sim" / "Vapv_tb"
    inputs = Path(args.inputs).resolve() if args.inputs else None
    known = load_known_failures()
    label = f"{args.label}: " if args.label else ""

    available = sorted(path.stem for path in CASES_DIR.glob("*.yaml"))
    names = args.names or available
    unknown = [name for name in names if name not in available]
    names = sorted((name for name in names if name in available), key=expected_cycles, reverse=True)
    for name in unknown:
        print(f"{label}FAIL {name}: no case file {name}.yaml in {CASES_DIR.relative_to(ROOT)}", flush=True)

    slots = JobSlots()
    sharing = ", sharing make's job slots" if slots.shared else ""
    print(f"{label}running {len(names)} cases, longest first, on {args.jobs} jobs{sharing}, "
          f"logs in {build / 'cases'}", flush=True)
    passed = 0
    failed = len(unknown)
    expected_failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = [pool.submit(run_case, name, build, sim, args.timeout, inputs, slots)
                   for name in names]
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            name, ok, reason, seconds = future.result()
            progress = f"{label}[{done}/{len(names)}]"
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
        print(f"{label}known failure {name}: {known[name]}")
    closing = f"{passed} passed, {failed} failed"
    print(label + closing, flush=True)
    summary.write_text(closing + "\n")
    if failed or passed + len(expected_failures) == 0:
        sys.exit(1)


if __name__ == "__main__":
    main()
