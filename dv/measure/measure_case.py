# Measurement case runner

import json
import os
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES_DIR = ROOT / "dv" / "tests" / "cases" / "measure"
SCENE = ROOT / "dv" / "scene" / "apv_scene.py"
MODEL = ROOT / "dv" / "model" / "apv_model.py"

sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import apv_records as rec  # noqa: E402
from run_tests import read_knobs, write_peaks, write_stat_expectations  # noqa: E402


# Hold this to print a block of lines while other cases run side by side
OUTPUT_LOCK = threading.RLock()


class CannotRun(Exception):
    pass


def say(tag, message):
    with OUTPUT_LOCK:
        print(f"{tag}: {message}", flush=True)


def run_logged(tag, step, command, log_path):
    started = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(str(part) for part in command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT, check=False)
    if result.returncode != 0:
        tail = Path(log_path).read_text(errors="replace").splitlines()[-3:]
        raise CannotRun(f"{step} exited with {result.returncode}: {' / '.join(tail)}")
    say(tag, f"{step} done in {time.monotonic() - started:.0f} s")


def count_lines(path):
    if not path.exists():
        return 0
    with open(path, "rb") as handle:
        return sum(1 for _ in handle)


def prepare(tag, name, build, case_file=None):
    """Scene and model of one measurement case, in its own folder under the build folder."""
    case_file = Path(case_file) if case_file else CASES_DIR / f"{name}.yaml"
    if not case_file.exists():
        raise CannotRun(f"no case file {case_file}")
    case_dir = Path(build).resolve() / "measure" / name
    case_dir.mkdir(parents=True, exist_ok=True)
    for stale in ("actual.txt", "sim.log", "expected.txt", "model.json", "peaks.txt", "stat_expected.txt"):
        (case_dir / stale).unlink(missing_ok=True)

    say(tag, f"scene {name} into {case_dir}")
    run_logged(tag, "scene", [sys.executable, SCENE, "--case", case_file, "--out", case_dir], case_dir / "scene.log")
    say(tag, "reference model")
    run_logged(tag, "model", [sys.executable, MODEL, "--case-dir", case_dir], case_dir / "model.log")

    # Give the testbench the model's peak and counter figures to check as well
    write_peaks(case_dir, case_dir / "peaks.txt")
    write_stat_expectations(case_dir, case_dir)
    return case_dir


def simulate(tag, name, build, case_dir, extra=()):
    """Run the testbench on a prepared case and return (passed, reason); the records go to actual.txt."""
    sim = Path(build).resolve() / "sim" / "Vapv_tb"
    if not sim.exists():
        raise CannotRun(f"testbench binary {sim} not built")
    try:
        knobs = read_knobs(case_dir)
    except ValueError as error:
        raise CannotRun(str(error)) from None
    actual = case_dir / "actual.txt"
    expected = count_lines(case_dir / "expected.txt")
    command = [
        sim,
        f"+case_dir={case_dir}",
        f"+case={name}",
        *(f"+{knob}={value}" for knob, value in knobs.items()),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{max(knobs.get('seed', 1), 1)}",
        f"+dump_records={actual}",
        *extra,
    ]
    say(tag, f"simulation of {name}, {expected} records expected, hblank {knobs.get('hblank', 0)}, "
        f"vblank {knobs.get('vblank', 0)}")

    # Report the records received while the simulation runs
    started = time.monotonic()
    finished = threading.Event()

    def report():
        while not finished.wait(30):
            say(tag, f"  {count_lines(actual)} of {expected} records after {time.monotonic() - started:.0f} s")

    reporter = threading.Thread(target=report, daemon=True)
    reporter.start()
    log_path = case_dir / "sim.log"
    with open(log_path, "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=case_dir, check=False)
    finished.set()
    reporter.join()
    say(tag, f"simulation ended in {time.monotonic() - started:.0f} s, {count_lines(actual)} records")

    lines = log_path.read_text(errors="replace").splitlines()
    if result.returncode == 0 and any(line.startswith(f"PASS {name}") for line in lines):
        return True, ""
    for line in lines:
        if line.startswith(f"FAIL {name}"):
            return False, line.partition(": ")[2] or line
    return False, f"exit code {result.returncode}, no PASS line in {log_path}"


def run(tag, name, build, extra=(), case_file=None):
    """Prepare and simulate a case; a simulation that fails leaves its records for a partial figure."""
    case_dir = prepare(tag, name, build, case_file)
    passed, reason = simulate(tag, name, build, case_dir, extra)
    if passed:
        say(tag, "the RTL records match the reference model")
    else:
        say(tag, f"simulation FAILED: {reason}")
    return case_dir, passed, reason


def records(case_dir):
    path = case_dir / "actual.txt"
    if not path.exists():
        raise CannotRun(f"no records dumped to {path}")
    return [rec.decode(beat0, beat1) for beat0, beat1 in rec.read_records(path)]


def model_frames(case_dir):
    return json.loads((case_dir / "model.json").read_text())["frames"]


def model_batches(case_dir):
    return json.loads((case_dir / "model.json").read_text())["batches"]


def verdict(tag, figure, passed, ran):
    """Print the closing line and return the exit status."""
    if not ran:
        say(tag, f"FAIL, cannot measure: {figure}")
        return 1
    say(tag, f"{'PASS' if passed else 'FAIL'}, {figure}")
    return 0 if passed else 1


def main_wrapper(tag, body):
    started = time.monotonic()
    try:
        status = body()
    except CannotRun as error:
        say(tag, f"FAIL, cannot measure: {error}")
        status = 1
    say(tag, f"finished in {time.monotonic() - started:.0f} s")
    sys.exit(status)


def environment_build():
    return os.environ.get("BUILD", "build")
