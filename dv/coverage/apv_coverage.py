#!/usr/bin/env python3
"""Arua-PTV code coverage and cover point report."""

import argparse
import collections
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TARGET = 90.0


def fail(message):
    print(f"coverage: FAILED, {message}", flush=True)
    sys.exit(1)


def run_tool(command, source):
    shown = [str(part) for part in command if not str(part).endswith("coverage.dat")]
    print("coverage: " + " ".join(shown), flush=True)
    result = subprocess.run(command, cwd=source, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"{command[0]} exit code {result.returncode}: {result.stdout[-400:]}{result.stderr[-400:]}")


def parse_lines(text):
    """Expand a Verilator line list such as 58-60,63 into numbers."""
    numbers = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path.name} line {number} unparsed")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        for key in ("f", "l", "t", "page"):
            if key not in fields:
                fail(f"{path.name} line {number} has no '{key}' field")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def read_info_lines(path):
    """Line hits per file from the lcov file that verilator_coverage writes."""
    lines = collections.defaultdict(dict)
    source = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif line.startswith("DA:") and source:
            number, count = line[3:].split(",")[:2]
            lines[source][int(number)] = max(lines[source].get(int(number), 0), int(count))
    return lines


def read_exclusions(path):
    """Lines of the form: file | text of the excluded line | reason."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not all(parts):
            fail(f"{path.name} line {number} needs file | line text | reason")
        exclusions.append((number, *parts))
    return exclusions


def locate_exclusions(exclusions, path, source_root):
    """Every exclusion must name exactly one line of its file."""
    excluded = collections.defaultdict(set)
    for number, source, text, _reason in exclusions:
        file_path = source_root / source
        if not file_path.exists():
            fail(f"{path.name} line {number}: {source} does not exist")
        hits = [index for index, line in enumerate(file_path.read_text().splitlines(), 1)
                if text in line]
        if len(hits) != 1:
            fail(f"{path.name} line {number}: '{text}' matches {len(hits)} lines of {source}, not one")
        excluded[source].add(hits[0])
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="coverage build folder, with cases/")
    parser.add_argument("--source", default=str(ROOT),
                        help="copy of the sources that the coverage build compiled")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    args = parser.parse_args()

    build = Path(args.build)
    if not build.is_absolute():
        build = ROOT / build
    source_root = Path(args.source).resolve()
    if not (source_root / "rtl").is_dir():
        fail(f"{source_root} holds no rtl/ folder")
    if shutil.which("verilator_coverage") is None:
        fail("verilator_coverage is not on PATH")

    # Collect one data file per case
    case_dirs = sorted(path for path in (build / "cases").glob("*") if path.is_dir())
    data_files = [path / "coverage.dat" for path in case_dirs if (path / "coverage.dat").exists()]
    for path in case_dirs:
        if not (path / "coverage.dat").exists():
            print(f"coverage: no data from {path.name}, its simulation did not reach $finish",
                  flush=True)
    if not data_files:
        fail(f"no coverage.dat under {build / 'cases'}")
    print(f"coverage: merging {len(data_files)} of {len(case_dirs)} cases", flush=True)

    # Merge and annotate with the standard tool
    merged = build / "merged.dat"
    info = build / "merged.info"
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    run_tool(["verilator_coverage", "--write", merged, *data_files], source_root)
    run_tool(["verilator_coverage", "--write-info", info, merged], source_root)
    run_tool(["verilator_coverage", "--annotate-all", "--annotate", annotated, merged], source_root)

    points = read_points(merged)
    line_hits = read_info_lines(info)
    exclusion_path = Path(args.exclusions)
    if not exclusion_path.is_absolute():
        exclusion_path = ROOT / exclusion_path
    exclusions = read_exclusions(exclusion_path)
    excluded = locate_exclusions(exclusions, exclusion_path, source_root)
    print(f"coverage: {len(exclusions)} exclusions from {exclusion_path}", flush=True)

    # Branch points, and the lines of excluded branch bodies
    branches = collections.defaultdict(list)
    excluded_lines = collections.defaultdict(set)
    for point in points:
        source = point["f"]
        if point["t"] != "branch" or not source.startswith("rtl/"):
            continue
        line = int(point["l"])
        if line in excluded[source]:
            excluded_lines[source].update(parse_lines(point.get("S", "")))
            continue
        branches[source].append(point)
    for source, lines in excluded.items():
        excluded_lines[source].update(lines)

    # Sum lines and branches per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    misses = []
    sources = sorted({source for source in line_hits if source.startswith("rtl/")} | set(branches))
    for source in sources:
        unit = source.split("/")[1]
        text = (source_root / source).read_text(errors="replace").splitlines()

        def quote(line):
            return text[line - 1].strip() if 0 < line <= len(text) else "?"

        for line, count in sorted(line_hits.get(source, {}).items()):
            if line in excluded_lines[source]:
                continue
            units[unit][1] += 1
            if count:
                units[unit][0] += 1
            else:
                misses.append(f"{source}:{line} line | {quote(line)}")
        for point in branches[source]:
            units[unit][3] += 1
            if point["count"]:
                units[unit][2] += 1
            else:
                misses.append(f"{source}:{point['l']} branch {point.get('o', '')} "
                              f"| {quote(int(point['l']))}")
    if not units:
        fail("no rtl/ points in the merged data")

    print(f"\n{'unit':<10} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        print(f"{unit:<10} {figures[0]:>7}/{figures[1]:<7} {percent(*figures[:2]):>6.1f}% "
              f"{figures[2]:>7}/{figures[3]:<7} {percent(*figures[2:]):>6.1f}%")
    line_percent = percent(*total[:2])
    branch_percent = percent(*total[2:])
    print(f"{'total':<10} {total[0]:>7}/{total[1]:<7} {line_percent:>6.1f}% "
          f"{total[2]:>7}/{total[3]:<7} {branch_percent:>6.1f}%\n")
    blocks = [point for point in points if point["t"] == "line" and point["f"].startswith("rtl/")
              and int(point["l"]) not in excluded_lines[point["f"]]]
    blocks_hit = sum(1 for point in blocks if point["count"])
    print(f"coverage: statement blocks {blocks_hit}/{len(blocks)} "
          f"({percent(blocks_hit, len(blocks)):.1f}%), for information")
    (build / "misses.txt").write_text("".join(miss + "\n" for miss in misses))
    print(f"coverage: {len(misses)} missed lines and branches listed in {build / 'misses.txt'}, "
          f"annotated sources in {annotated}", flush=True)

    # Cover points named in the bind modules
    expected = []
    for path in sorted((source_root / "dv" / "coverage").glob("apv_cover_*.sv")):
        expected += re.findall(r"^\s*(c_\w+)\s*:\s*$", path.read_text(), flags=re.MULTILINE)
    if not expected:
        fail("no cover points found in dv/coverage/apv_cover_*.sv")
    hits = collections.Counter()
    seen = set()
    for point in points:
        if point["t"] != "user":
            continue
        for name in expected:
            if re.search(rf"\b{name}\b", point.get("o", "") + " " + point["page"]):
                seen.add(name)
                hits[name] += point["count"]
    problems = []
    print(f"{'cover point':<24} {'hits':>10}  result")
    for name in expected:
        if name not in seen:
            print(f"{name:<24} {'-':>10}  NO DATA")
            problems.append(f"cover point {name} has no data")
        else:
            print(f"{name:<24} {hits[name]:>10}  {'hit' if hits[name] else 'MISSED'}")
            if not hits[name]:
                problems.append(f"cover point {name} missed")

    # Decide
    if line_percent < TARGET:
        problems.append(f"line coverage {line_percent:.1f}% is under {TARGET:.0f}%")
    if branch_percent < TARGET:
        problems.append(f"branch coverage {branch_percent:.1f}% is under {TARGET:.0f}%")
    print("")
    if problems:
        for problem in problems:
            print(f"coverage: {problem}")
        fail(f"{len(problems)} problem{'s' if len(problems) > 1 else ''}")
    print(f"coverage: passed, lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(expected)} cover points hit")


if __name__ == "__main__":
    main()
