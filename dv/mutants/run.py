#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from job_slots import JobSlots  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
PROOFS = ROOT / "dv" / "mutants" / "equiv"
SOURCE = ROOT
MAX_WAIVERS = 2

# Quick settings of each unit test target. A row that passes them is run again on the
# whole target before it counts as a survivor, so the quick settings only save time.
QUICK = {
    "unit-detect": ("unit-detect", ["DETECT_UNIT_SEEDS=11"]),
    "unit-fit-fit": ("unit-fit-fit", ["FIT_UNIT_SEEDS=11"]),
    "unit-regs-tb": ("unit-regs-tb", ["REGS_SEEDS=steady_host:11"]),
    "unit-pstore": ("unit-pstore", ["PSTORE_CONFIGS=small tiny", "PSTORE_SEEDS=1 2"]),
    "unit-search": ("unit-search", []),
    "unit-assign": ("unit-assign", ["ASSIGN_CONFIGS=small"]),
    "unit-tracks": ("unit-tracks-small", [
        "TRACKS_UNIT_RUNS=normal:1 normal:2 deadline:11 reset:21 stop:31 restart:34 stoplate:41 "
        "stall:51 giveup:71 stopreset:36"]),
}

# Tests by the time a row of theirs takes, longest first, so that the last rows to finish are short
SLOWEST_FIRST = ("unit-tracks", "unit-pstore", "unit-search", "unit-assign", "unit-regs-tb",
                 "unit-detect", "unit-fit-fit")

# Rows of the RAM wrappers change the macro branch, which only a macro build elaborates, so
# their quick run is the macro configuration of the unit test
QUICK_BY_UNIT = {
    ("common", "unit-pstore"): ("unit-pstore", ["PSTORE_CONFIGS=macros"]),
}


def quick_plan(row):
    """Target and settings of a row's quick run."""
    return QUICK_BY_UNIT.get((row["unit"], row["test"]), QUICK[row["test"]])

SCRATCH_MAKEFILE = """\
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= 1
include dv/verilator.mk
include dv/sram/sram.mk
include $(sort $(wildcard dv/unit/*/unit.mk))
"""

FAILED = re.compile(r"\bFAILED\b")
CHECK = re.compile(r"\bFAIL\b|\bERROR\b|%Error|%Fatal|Assertion failed|watchdog")
NO_BUILD = re.compile(r"%Error: Exiting due to|\.(cpp|h):\d+:\d+: error:|%Error: Internal Error")
SEE_LOG = re.compile(r"see (\S+\.log)")


def read_table():
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            columns = fields
            continue
        rows.append(dict(zip(columns, fields)))
    return rows


def read_waivers(ids):
    waivers = {}
    if not WAIVERS.exists():
        return waivers, []
    problems = []
    for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            problems.append(f"waivers line {number}: {name} has no reason")
        elif name not in ids:
            problems.append(f"waivers line {number}: {name} is not in the table")
        waivers[name] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers, problems


def make_scratch(folder):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(SOURCE / "rtl", folder / "rtl")
    shutil.copytree(SOURCE / "dv", folder / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    (folder / "mutant.mk").write_text(SCRATCH_MAKEFILE)


def apply_mutant(folder, row):
    """Change the row's line in the scratch copy, following it when it has moved."""
    path = folder / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None, f"old text found {len(matches)} times"
        number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return number, ""


def own_slot_env():
    """Environment of a run that holds one job slot of the calling make and keeps to it."""
    env = {name: value for name, value in os.environ.items()
           if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env["TMPDIR"] = "/tmp"
    return env


def run_make(folder, target, settings, timeout, log_path):
    """Run one make target in the scratch copy and stop at its first failed check."""
    build = folder / "build"
    command = ["make", "--no-print-directory", "-f", "mutant.mk", f"BUILD={build}", "JOBS=1",
               target, *settings]

    start = time.monotonic()
    failed_line = ""
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace",
                                   start_new_session=True, env=own_slot_env())
        timer_expired = []

        def expire():
            timer_expired.append(True)
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        output = []
        for text in process.stdout:
            log.write(text)
            output.append(text.rstrip("\n"))
            if FAILED.search(text) and not failed_line:
                failed_line = text.strip()
                os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        timer.cancel()
    return {"code": process.returncode, "output": output, "failed": failed_line,
            "timeout": bool(timer_expired), "seconds": time.monotonic() - start}


def build_errors(folder, output):
    texts = list(output)
    for path in (folder / "build").rglob("*build*.log"):
        texts.extend(path.read_text(errors="replace").splitlines())
    if not any(NO_BUILD.search(text) for text in texts):
        return []
    return [text for text in texts if "%Error" in text or " error:" in text]


def first_check(folder, run):
    """The first failed check in the failing run's own logs, newest log first."""
    sources = []
    match = SEE_LOG.search(run["failed"])
    if match and Path(match.group(1)).exists():
        sources.append(Path(match.group(1)))
    logs = [path for path in (folder / "build").rglob("*.log") if "build" not in path.name]
    sources += sorted(logs, key=lambda path: path.stat().st_mtime, reverse=True)
    texts = [path.read_text(errors="replace").splitlines() for path in sources]
    for lines in texts + [run["output"]]:
        for text in lines:
            if CHECK.search(text) and not text.startswith(("verilator ", "make")) \
                    and "|| {" not in text:
                return text.strip()[:160]
    return ""


def decide(folder, run):
    if run["timeout"]:
        return "timeout", f"wall clock over {run['seconds']:.0f} s"
    errors = build_errors(folder, run["output"])
    if errors:
        return "no-build", errors[0].strip()[:160]
    if run["code"] == 0 and not run["failed"]:
        return "survived", ""

    # A failed run counts only with a check, an assertion or a watchdog behind it
    check = first_check(folder, run)
    if check:
        return "killed", check
    return "undecided", f"make exit code {run['code']} with no failed check in the logs"


def prove(folder, row, timeout):
    """Run the row's equivalence proof with the unmutated copy as gold and the mutant as gate."""
    configs = [PROOFS / f"{row['id']}.eqy", PROOFS / f"{row['id']}.sby"]
    config = next((path for path in configs if path.exists()), None)
    if config is None:
        return None
    proof = folder / "proof"
    shutil.rmtree(proof, ignore_errors=True)
    proof.mkdir()
    (proof / "gold").symlink_to(folder / "gold")
    (proof / "gate").symlink_to(folder)
    for path in PROOFS.iterdir():
        if path.suffix in (".sv", ".v") or path == config:
            shutil.copy(path, proof)
    tool = ["eqy", "-f", "-j", "2"] if config.suffix == ".eqy" else ["sby", "-f"]
    with open(proof / "proof.log", "w") as log:
        try:
            result = subprocess.run([*tool, config.name], cwd=proof, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout,
                                    env=own_slot_env())
            outcome = "passed" if result.returncode == 0 else "failed"
        except subprocess.TimeoutExpired:
            outcome = "timeout"
    return f"{tool[0]} {config.name}", outcome


def prune(folder):
    """Delete what a decided run built, keeping its logs."""
    for part in ("build", "proof"):
        for path in sorted((folder / part).rglob("*"), reverse=True):
            if path.is_symlink() or (path.is_file() and path.suffix != ".log"):
                path.unlink()
            elif path.is_dir() and not any(path.iterdir()):
                path.rmdir()


def slowest_first(row):
    """Sort key that starts rows with an equivalence proof and rows of slow tests first."""
    has_proof = any((PROOFS / f"{row['id']}{suffix}").exists() for suffix in (".eqy", ".sby"))
    test = row["test"]
    rank = SLOWEST_FIRST.index(test) if test in SLOWEST_FIRST else len(SLOWEST_FIRST)
    return (not has_proof, rank, row["id"])


def run_row(row, work, timeout, proof_timeout):
    folder = work / row["id"]
    make_scratch(folder)
    shutil.copytree(folder / "rtl", folder / "gold" / "rtl")
    number, problem = apply_mutant(folder, row)
    if number is None:
        return row, "line gone", problem, 0.0, ""
    moved = f"line {number}" if number != int(row["line"]) else ""

    # Run the quick settings, then the whole target before calling it a survivor
    target, settings = quick_plan(row)
    run = run_make(folder, target, settings, timeout, folder / "quick.log")
    result, how = decide(folder, run)
    seconds = run["seconds"]
    if result == "survived" and (target != row["test"] or settings):
        shutil.rmtree(folder / "build", ignore_errors=True)
        run = run_make(folder, row["test"], [], timeout, folder / "full.log")
        result, how = decide(folder, run)
        seconds += run["seconds"]
        how = (how + " (whole target)").strip() if result == "killed" else how

    # A survivor with a proof config is equivalent only while that proof passes
    if result == "survived":
        start = time.monotonic()
        proof = prove(folder, row, proof_timeout)
        seconds += time.monotonic() - start
        if proof:
            name, outcome = proof
            log = folder / "proof" / "proof.log"
            result, how = {
                "passed": ("equivalent", f"{name} passed"),
                "failed": ("survived", f"{name} FAILED, see {log}"),
                "timeout": ("timeout", f"{name} over {proof_timeout} s, see {log}"),
            }[outcome]
    prune(folder)
    return row, result, how, seconds, moved


def run_baseline(plan, work, timeout):
    """Run one target with its settings on the unmutated tree."""
    target, settings = plan
    # Make cannot take a colon in a folder name, and the tracks runs are named mode:seed
    name = "-".join([target] + [setting.split("=")[1].replace(" ", "_") for setting in settings])
    name = name.replace(":", "_")
    folder = work / f"baseline-{name}"
    make_scratch(folder)
    run = run_make(folder, target, list(settings), timeout, folder / "run.log")
    result, how = decide(folder, run)
    prune(folder)
    return result == "survived", how or result, run["seconds"]


def main():
    parser = argparse.ArgumentParser(description="apply each mutant to a copy and run its test")
    parser.add_argument("ids", nargs="*", help="rows to run, every row by default")
    parser.add_argument("--build", default=os.environ.get("BUILD", str(ROOT / "build")))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--proof-timeout", type=int, default=1800,
                        help="wall-clock seconds per equivalence proof")
    parser.add_argument("--units", default="", help="units whose rows run, all by default")
    parser.add_argument("--results", default="", help="results file, BUILD/mutants/results.tsv")
    parser.add_argument("--source", default=str(ROOT),
                        help="tree whose rtl/ and dv/ are copied, the work tree by default")
    args = parser.parse_args()
    global SOURCE
    SOURCE = Path(args.source).resolve()

    work = Path(args.build).resolve() / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    results_path = Path(args.results) if args.results else work / "results.tsv"
    started = time.monotonic()

    # Select rows and check the waivers
    rows = read_table()
    waivers, problems = read_waivers({row["id"] for row in rows})
    for problem in problems:
        print(f"mutants: {problem}", flush=True)
    units = args.units.split() or sorted({row["unit"] for row in rows})
    selected = [row for row in rows
                if (not args.ids or row["id"] in args.ids) and row["unit"] in units]
    selected.sort(key=slowest_first)
    skipped = [row for row in rows if row not in selected and not args.ids]
    for row in skipped:
        print(f"mutants: {row['id']} skipped, unit {row['unit']} is not in this run", flush=True)
    unknown = [test for test in {row["test"] for row in selected} if test not in QUICK]
    if unknown:
        sys.exit(f"mutants: no settings for test targets {' '.join(unknown)}")
    plans = {row["id"]: (quick_plan(row)[0], tuple(quick_plan(row)[1])) for row in selected}
    quick_plans = sorted(set(plans.values()))
    slots = JobSlots()
    sharing = ", sharing make's job slots" if slots.shared else ""
    print(f"mutants: {len(selected)} rows, {len(quick_plans)} baselines, {args.jobs} jobs{sharing}, "
          f"copies of {SOURCE} in {work}", flush=True)

    # Run the unmutated baselines beside the rows
    outcomes = []
    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        base_futures = {pool.submit(slots.run, run_baseline, plan, work, args.timeout): plan
                        for plan in quick_plans}
        row_futures = [pool.submit(slots.run, run_row, row, work, args.timeout, args.proof_timeout)
                       for row in selected]
        for future in concurrent.futures.as_completed(base_futures):
            plan = base_futures[future]
            passed, how, seconds = future.result()
            baselines[plan] = passed
            state = "passed" if passed else f"FAILED ({how})"
            print(f"mutants: baseline {' '.join([plan[0], *plan[1]])} {state} ({seconds:.0f} s)",
                  flush=True)
        # A kill found only by the whole target needs that target's own baseline, which
        # starts as soon as the first such kill comes in, so that it overlaps the other rows
        whole_futures = {}
        for done, future in enumerate(concurrent.futures.as_completed(row_futures), 1):
            row, result, how, seconds, moved = future.result()
            if result == "survived" and row["id"] in waivers:
                how = f"waived: {waivers[row['id']]}"
            outcomes.append((row, result, how, seconds, moved))
            where = f", {moved}" if moved else ""
            print(f"mutants: [{done}/{len(selected)}] {row['id']} {result} ({row['test']}{where}, "
                  f"{seconds:.0f} s) {how}".rstrip(), flush=True)
            whole = (row["test"], ())
            if how.endswith("(whole target)"):
                plans[row["id"]] = whole
                if whole not in whole_futures.values() and whole not in baselines:
                    whole_futures[pool.submit(slots.run, run_baseline, whole, work,
                                              args.timeout)] = whole

        for future in concurrent.futures.as_completed(whole_futures):
            plan = whole_futures[future]
            passed, how, seconds = future.result()
            baselines[plan] = passed
            state = "passed" if passed else f"FAILED ({how})"
            print(f"mutants: baseline {plan[0]}, whole target, {state} ({seconds:.0f} s)",
                  flush=True)

    # Rows of a failing baseline prove nothing
    final = []
    for row, result, how, seconds, moved in outcomes:
        plan = plans[row["id"]]
        if not baselines.get(plan, False) and result in ("killed", "survived", "equivalent"):
            result, how = "undecided", f"baseline of {' '.join([plan[0], *plan[1]])} failed"
        final.append((row, result, how, seconds, moved))
    final.sort(key=lambda item: item[0]["id"])
    with open(results_path, "w") as results:
        results.write("id\tresult\thow\tseconds\n")
        for row, result, how, seconds, moved in final:
            note = f"{how}; {moved}" if moved and how else how or moved
            results.write(f"{row['id']}\t{result}\t{note}\t{seconds:.0f}\n")

    # Summarize
    count = {name: sum(1 for item in final if item[1] == name)
             for name in ("killed", "survived", "equivalent", "no-build", "line gone",
                          "timeout", "undecided")}
    unwaived = [item[0]["id"] for item in final if item[1] == "survived"
                and item[0]["id"] not in waivers]
    for row, result, how, _, _ in final:
        if result in ("no-build", "line gone"):
            print(f"mutants: {row['id']} {result}, the row leaves the table: {how}")
        elif result in ("timeout", "undecided"):
            print(f"mutants: {row['id']} {result} is no kill: {how}")
    for name in unwaived:
        print(f"mutants: {name} survived with no waiver")
    print(f"mutants: results in {results_path}, {time.monotonic() - started:.0f} s wall clock")
    waived = sum(1 for item in final if item[1] == "survived" and item[0]["id"] in waivers)
    print(f"mutants: {count['equivalent']} survivors proved equivalent, {waived} waived, "
          f"{count['line gone']} line gone, {count['timeout']} timed out, "
          f"{count['undecided']} undecided")
    survived = count["survived"] + count["equivalent"]
    print(f"{count['killed']} killed, {survived} survived, {count['no-build']} no-build", flush=True)
    if problems or unwaived or count["timeout"] or count["undecided"] or not all(baselines.values()):
        sys.exit(1)


if __name__ == "__main__":
    main()
