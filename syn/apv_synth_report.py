#!/usr/bin/env python3
# Arua-PTV synthesis report

import argparse
import collections
import json
import re
import sys
from pathlib import Path

SRAM_LIMIT_BITS = 3_000_000
MACRO_LIMIT = 100
FLOP_GROUPS = 10
MUL_LIMIT = 8
DIVIDER_LIMIT = 1
FLOP_MAX_BITS = 4096
BLOCK_CELL_LIMIT = 50_000
CLOCK_PS = 2083
IO_FRACTION = 0.2
DIVIDER_SOURCE = "rtl/fit/apv_fit_div.sv"
WRAPPER_SOURCES = {
    "rtl/common/apv_ram_sp.sv": "RAM 1P",
    "rtl/common/apv_ram_1r1w.sv": "RAM 1R1W",
    "rtl/common/apv_fifo.sv": "FIFO",
}
DIVIDE_CELLS = ("$div", "$mod", "$divfloor", "$modfloor", "$divmod", "$pow")
MACRO_TYPE = re.compile(r"^(fakeram\w*|fakeregfile\w*)_(\d+)x(\d+)$")
FLOP_TYPE = re.compile(r"(ASYNC_)?DFF|SDF")
MACRO_NAME = re.compile(r"^(.*)\.g_macro\.g_column\[(\d+)\]\.g_row\[(\d+)\]\.")


class ReportError(Exception):
    pass


def source_file(cell):
    return cell.get("attributes", {}).get("src", "").split(":")[0]


def top_module(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    modules = json.loads(path.read_text())["modules"]
    tops = [m for m in modules.values() if int(m.get("attributes", {}).get("top", "0"), 2)]
    if len(tops) != 1:
        raise ReportError(f"{path} has no single top module")
    return tops[0]


def parameter(cell, name):
    return int(cell["parameters"][name], 2)


def read_arrays(path, required):
    """Every memory of the behavioural elaboration, with its instance path and kind."""
    arrays = []
    for name, cell in top_module(path)["cells"].items():
        if not cell["type"].startswith("$mem"):
            continue
        source = source_file(cell)
        kind = WRAPPER_SOURCES.get(source)
        if kind is None:
            kind = "ROM" if parameter(cell, "WR_PORTS") == 0 else "registers"
            instance = source if name.startswith("$") else name
        else:
            instance = re.sub(r"(\.g_array)?\.mem(_r)?$", "", name)
        arrays.append({
            "instance": instance,
            "kind": kind,
            "words": parameter(cell, "SIZE"),
            "width": parameter(cell, "WIDTH"),
        })
    # A unit such as apv_search holds no array, but the whole design always does
    if not arrays and required:
        raise ReportError(f"{path} holds no memory")
    return sorted(arrays, key=lambda array: array["instance"])


def read_word_level(path):
    """Macros per wrapper, flop memories, multipliers, dividers and divider instances."""
    top = top_module(path)
    macros = collections.defaultdict(lambda: collections.defaultdict(list))
    flop_memories = set()
    multipliers = []
    divides = []
    for name, cell in top["cells"].items():
        kind = cell["type"]
        match = MACRO_TYPE.match(kind)
        if match:
            place = MACRO_NAME.match(name)
            if not place:
                raise ReportError(f"macro {name} is not inside a RAM wrapper")
            macros[place.group(1)][int(place.group(2))].append(
                (kind, int(match.group(2)), int(match.group(3))))
        elif kind.startswith("$mem"):
            flop_memories.add(re.sub(r"(\.g_array)?\.mem(_r)?$", "", name))
        elif kind == "$mul":
            multipliers.append((cell["attributes"].get("src", name),
                                parameter(cell, "A_WIDTH"), parameter(cell, "B_WIDTH")))
        elif kind in DIVIDE_CELLS:
            divides.append((kind, cell["attributes"].get("src", name)))

    # Count divider instances by the hierarchy of their registers
    prefixes = set()
    for name, cell in top["cells"].items():
        if name.startswith("$driver$") and source_file(cell) == DIVIDER_SOURCE:
            prefixes.add(tuple(name[len("$driver$"):].split(".")[:-1]))
    instances = {p for p in prefixes if not any(p[:len(q)] == q and p != q for q in prefixes)}
    return macros, flop_memories, sorted(multipliers), divides, sorted(".".join(p) for p in instances)


def read_netlist(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    cells = collections.Counter()
    flop_names = []
    for match in re.finditer(r"^\s+([A-Za-z_]\w*)\s+(\\\S+|\w+)\s*\($", path.read_text(), re.M):
        cells[match.group(1)] += 1
        if FLOP_TYPE.match(match.group(1)):
            flop_names.append(match.group(2))
    if not cells:
        raise ReportError(f"{path} holds no cell")
    return cells, flop_names


def read_units(path, top):
    """Cells, flops and macros of each unit instance of the top, and of the top's own glue."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    modules = json.loads(path.read_text()).get("modules", {})
    if not modules:
        raise ReportError(f"{path} lists no module")
    names = {name.lstrip("\\"): {kind.lstrip("\\"): n for kind, n in stat.get("num_cells_by_type", {}).items()}
             for name, stat in modules.items()}
    submodules = {name.lstrip("\\"): stat.get("num_submodules", 0) for name, stat in modules.items()}
    if top not in names:
        raise ReportError(f"{path} has no module {top}")

    def count(types):
        cells = sum(n for kind, n in types.items() if kind not in names)
        flops = sum(n for kind, n in types.items() if FLOP_TYPE.match(kind))
        macros = sum(n for kind, n in types.items() if MACRO_TYPE.match(kind))
        return {"cells": cells, "flops": flops, "macros": macros}

    units = {}
    glue = dict(names[top])
    for kind, number in names[top].items():
        if kind not in names:
            continue
        if submodules[kind]:
            raise ReportError(f"unit {kind} still holds submodules")
        unit = kind.split("$", 1)[1][len(top) + 1:] if "$" in kind else kind
        units[unit] = count(names[kind])
        units[unit]["cells"] *= number
        units[unit]["flops"] *= number
        units[unit]["macros"] *= number
        del glue[kind]
    if not units:
        raise ReportError(f"{path} lists no unit under {top}")
    units["(top)"] = count(glue)
    return units


def read_flow_stat(path):
    """Cells, flops and macros of one block in the flow's synthesis report."""
    text = path.read_text()
    total = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
    if not total:
        raise ReportError(f"{path} gives no cell count")
    kinds = collections.Counter()
    for match in re.finditer(r"^\s*(\d+)\s+\S+\s+([A-Za-z_]\w*)$", text, re.M):
        kinds[match.group(2)] += int(match.group(1))
    return {
        "cells": int(total.group(1)),
        "flops": sum(n for kind, n in kinds.items() if FLOP_TYPE.match(kind)),
        "macros": sum(n for kind, n in kinds.items() if MACRO_TYPE.match(kind)),
    }


def read_blocks(pnr, nicknames):
    """The flow's figures of every hardened block that has a synthesis report under pnr."""
    blocks = {}
    for nickname in nicknames:
        path = pnr / "reports" / "asap7" / nickname / "base" / "synth_stat.txt"
        blocks[nickname] = read_flow_stat(path) if path.is_file() else None
    return blocks


def flop_groups(flop_names):
    """Flops per register, a register being a flop name without its bit indices."""
    groups = collections.Counter()
    for name in flop_names:
        groups[re.sub(r"(\[\d+\])+$", "", re.sub(r"_DFF\w*$", "", name.lstrip("\\")))] += 1
    return groups


def read_area(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    match = re.search(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", path.read_text())
    if not match:
        raise ReportError(f"{path} gives no chip area")
    return float(match.group(1))


def read_value(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    numbers = re.findall(r"-?\d+(?:\.\d+)?", path.read_text())
    if not numbers:
        raise ReportError(f"{path} gives no value")
    return float(numbers[-1])


def read_paths(path):
    """Start, end and slack of each line of an OpenSTA summary report."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    paths = []
    for line in path.read_text().splitlines():
        fields = [f for f in line.split() if not (f.startswith("(") and f.endswith(")"))]
        if len(fields) < 3 or line.startswith("-") or fields[0] == "Startpoint" or line == "No paths found.":
            continue
        try:
            slack = float(fields[-1])
        except ValueError:
            raise ReportError(f"{path}: cannot read '{line}'") from None
        paths.append((fields[0], fields[1], slack))
    return paths


def read_timing(out, tag):
    worst = read_paths(out / f"{tag}_worst.txt")
    if not worst:
        raise ReportError(f"{out / tag}_worst.txt lists no path")
    check = out / f"{tag}_check.txt"
    if not check.exists():
        raise ReportError(f"missing {check}")
    return {
        "check": check.read_text().splitlines(),
        "wns": read_value(out / f"{tag}_wns.txt"),
        "tns": read_value(out / f"{tag}_tns.txt"),
        "worst": worst,
        "failing": [path for path in read_paths(out / f"{tag}_failing.txt") if path[2] < 0],
    }


def unit_of(pin):
    parts = pin.lstrip("\\").split(".")
    return ".".join(parts[:2]) if len(parts) > 2 else parts[0].split("/")[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--top", default="apv_top")
    parser.add_argument("--pnr", type=Path, help="layout folder that holds the flow's synthesis reports")
    parser.add_argument("--blocks", nargs="*", default=[], help="flow nicknames of the hardened blocks")
    args = parser.parse_args()
    out = args.dir
    lines = []
    failures = []

    def say(text=""):
        lines.append(text)

    try:
        arrays = read_arrays(out / "arrays.json", args.top == "apv_top")
        macros, flop_memories, multipliers, divides, dividers = read_word_level(out / "word_level.json")
        cells, flop_names = read_netlist(out / "apv_top.v")
        units = read_units(out / "units.json", args.top)
        area = read_area(out / "stat.txt")
        timing = {tag: read_timing(out, tag) for tag in ("sta", "sta_light")}
        blocks = read_blocks(args.pnr, args.blocks) if args.pnr else {}
        seconds = {tool: read_value(out / f"{tool}_seconds.txt") for tool in ("yosys", "sta", "sta_light")}
    except ReportError as error:
        print(f"synth: FAILED, {error}")
        return 1

    # Cells
    macro_cells = sum(n for kind, n in cells.items() if MACRO_TYPE.match(kind))
    macro_bits = sum(n * int(MACRO_TYPE.match(kind).group(2)) * int(MACRO_TYPE.match(kind).group(3))
                     for kind, n in cells.items() if MACRO_TYPE.match(kind))
    flops = sum(n for kind, n in cells.items() if FLOP_TYPE.match(kind))
    latches = sum(n for kind, n in cells.items() if re.match(r"D[HL]Lx", kind))
    say(f"Arua-PTV synthesis, {args.top} at default parameters, ASAP7 RVT slow corner")
    say(f"run time: yosys {seconds['yosys']:.0f} s, opensta {seconds['sta']:.0f} s "
        f"and {seconds['sta_light']:.0f} s")
    say()
    say("Cells")
    say(f"  total cells          {sum(cells.values()):>9,}")
    say(f"  standard cells       {sum(cells.values()) - macro_cells:>9,}")
    say(f"  SRAM macros          {macro_cells:>9,}")
    say(f"  flops                {flops:>9,}")
    say(f"  latches              {latches:>9,}")
    say(f"  area (um^2)          {area:>11,.1f}")
    if latches:
        failures.append(f"{latches} latches in the netlist")
    flop_units = collections.Counter(name.lstrip("\\").split(".")[0] for name in flop_names)
    top_flops = sum(n for unit, n in flop_units.items() if unit not in units)
    say("  by unit: cells as synthesized with the unit kept whole, flops of the flattened netlist")
    say(f"    {'unit':<20} {'cells':>9} {'flops':>9} {'macros':>7}")
    for unit, figures in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        unit_flops = top_flops if unit == "(top)" else flop_units.get(unit, 0)
        say(f"    {unit:<20} {figures['cells']:>9,} {unit_flops:>9,} {figures['macros']:>7,}")

    # Hardened blocks, as the layout flow synthesizes them
    if blocks:
        say(f"  hardened blocks: the flow's synthesis in {args.pnr} against the limit of "
            f"{BLOCK_CELL_LIMIT:,} cells, beside the unit above")
        say(f"    {'block':<20} {'flow cells':>10} {'flops':>9} {'macros':>7} {'unit cells':>10}  limit")
        unchecked = []
        for nickname, figures in blocks.items():
            block = "apv_" + nickname.split("_apv_")[-1]
            unit = units.get("u_" + block.removeprefix("apv_"))
            unit_cells = f"{unit['cells']:>10,}" if unit else f"{'n/a':>10}"
            if figures is None:
                unchecked.append(block)
                say(f"    {block:<20} {'not run':>10} {'':>9} {'':>7} {unit_cells}  unchecked")
                continue
            verdict = "within" if figures["cells"] <= BLOCK_CELL_LIMIT else "ABOVE"
            say(f"    {block:<20} {figures['cells']:>10,} {figures['flops']:>9,} {figures['macros']:>7,} "
                f"{unit_cells}  {verdict}")
            if figures["cells"] > BLOCK_CELL_LIMIT:
                failures.append(f"{block} has {figures['cells']:,} cells in the flow, above {BLOCK_CELL_LIMIT:,}")
        if unchecked:
            say(f"    no flow synthesis, size unchecked: {', '.join(unchecked)} "
                f"(make pnr BLOCK=<unit> PNR_STEP=synth)")
    say(f"  {FLOP_GROUPS} largest flop groups")
    for group, count in flop_groups(flop_names).most_common(FLOP_GROUPS):
        say(f"    {count:>7,}  {group}")

    # SRAM macros of the netlist against the limits
    say()
    say("SRAM macros in the netlist")
    for kind, number in sorted((kind, n) for kind, n in cells.items() if MACRO_TYPE.match(kind)):
        match = MACRO_TYPE.match(kind)
        say(f"  {number:>4} x {kind:<22} {number * int(match.group(2)) * int(match.group(3)):>10,} bits")
    bits_verdict = "within" if macro_bits <= SRAM_LIMIT_BITS else "ABOVE"
    count_verdict = "within" if macro_cells <= MACRO_LIMIT else "ABOVE"
    say(f"  macro bits {macro_bits:,}, {bits_verdict} the limit of {SRAM_LIMIT_BITS:,}")
    say(f"  macros {macro_cells:,}, {count_verdict} the limit of {MACRO_LIMIT}")
    if macro_bits > SRAM_LIMIT_BITS:
        failures.append(f"SRAM macro bits {macro_bits:,} above {SRAM_LIMIT_BITS:,}")
    if macro_cells > MACRO_LIMIT:
        failures.append(f"{macro_cells} SRAM macros, above {MACRO_LIMIT}")

    # Storage arrays of the wrappers and FIFOs
    say()
    say("Storage arrays (RAM wrappers and FIFOs)")
    say(f"  {'array':<36} {'kind':<8} {'words x bits':>13} {'implementation':<38} {'bits':>10} {'macro bits':>10}")
    total_bits = 0
    macro_total = 0
    flop_bits = 0
    for array in arrays:
        if array["kind"] in ("ROM", "registers"):
            continue
        bits = array["words"] * array["width"]
        total_bits += bits
        columns = macros.get(array["instance"], {})
        if columns:
            used = collections.Counter(kind for column in columns.values() for kind, _, _ in column)
            capacity = sum(depth * width for column in columns.values() for _, depth, width in column)
            covered_width = sum(column[0][2] for column in columns.values())
            covered_depth = min(len(column) * column[0][1] for column in columns.values())
            if covered_width < array["width"] or covered_depth < array["words"]:
                failures.append(f"macros of {array['instance']} do not cover {array['words']} x {array['width']}")
            implementation = ", ".join(f"{n} x {kind}" for kind, n in sorted(used.items()))
            macro_total += capacity
        else:
            implementation = "flops"
            capacity = 0
            flop_bits += bits
            if bits > FLOP_MAX_BITS:
                failures.append(f"{array['instance']} holds {bits} bits in flops, above {FLOP_MAX_BITS}")
            if array["instance"] not in flop_memories:
                failures.append(f"{array['instance']} is neither a macro nor a flop array")
        size = f"{array['words']} x {array['width']}"
        say(f"  {array['instance']:<36} {array['kind']:<8} {size:>13} {implementation:<38} {bits:>10,} {capacity:>10,}")
    unknown = set(macros) - {array["instance"] for array in arrays}
    for instance in sorted(unknown):
        failures.append(f"macros under {instance} belong to no array")
    say(f"  array bits {total_bits:,} ({total_bits - flop_bits:,} in macros of {macro_total:,} macro bits, "
        f"{flop_bits:,} in flops); the macro bits above count against the limit")
    if macro_total != macro_bits:
        failures.append(f"wrapper macros hold {macro_total:,} bits, the netlist {macro_bits:,}")

    # Register arrays inside the units
    say()
    say("Flop arrays outside the wrappers and FIFOs (not counted against the limit)")
    register_bits = 0
    for array in arrays:
        if array["kind"] not in ("ROM", "registers"):
            continue
        bits = array["words"] * array["width"]
        register_bits += bits
        size = f"{array['words']} x {array['width']}"
        say(f"  {array['instance']:<46} {array['kind']:<10} {size:>10} {bits:>8,}")
    say(f"  total {register_bits:,} bits")

    # Multipliers and dividers
    say()
    say(f"Multipliers ($mul before techmap): {len(multipliers)}, limit {MUL_LIMIT}")
    for source, a_width, b_width in multipliers:
        say(f"  {a_width:>2} x {b_width:<2}  {source}")
    say(f"Dividers: {len(divides)} $div/$mod cells, {len(dividers)} radix-4 divider instance(s), "
        f"limit {DIVIDER_LIMIT}")
    for kind, source in divides:
        say(f"  {kind} {source}")
    for instance in dividers:
        say(f"  apv_fit_div {instance}")
    if len(multipliers) > MUL_LIMIT:
        failures.append(f"{len(multipliers)} multipliers, limit {MUL_LIMIT}")
    if divides:
        failures.append(f"{len(divides)} $div/$mod cells")
    if len(divides) + len(dividers) > DIVIDER_LIMIT:
        failures.append(f"{len(divides) + len(dividers)} dividers, limit {DIVIDER_LIMIT}")

    # Timing, as synthesized and with light macro pins
    say()
    say(f"Timing: {CLOCK_PS} ps clock, slow corner, ideal clock, inputs and outputs "
        f"{IO_FRACTION:.0%} of the period, reset not timed")
    for tag, title in (("sta", "PDK macro libraries"),
                       ("sta_light", "macro input pins at one gate load, as if buffered")):
        view = timing[tag]
        say(f"  {title}")
        for line in view["check"]:
            say(f"    check_setup: {line.strip()}")
        say(f"    worst negative slack   {min(view['wns'], 0.0):10.1f} ps")
        say(f"    total negative slack   {view['tns']:10.1f} ps")
        say(f"    failing endpoints      {len(view['failing']):10,}")
        say("    10 worst paths")
        for start, end, slack in view["worst"][:10]:
            say(f"      {slack:8.1f}  {start}  ->  {end}")
        groups = collections.defaultdict(list)
        for start, end, slack in view["failing"]:
            groups[(unit_of(start), unit_of(end))].append(slack)
        if groups:
            say("    failing endpoints by start and end instance")
            for (start, end), slacks in sorted(groups.items(), key=lambda item: min(item[1])):
                say(f"      {len(slacks):6,} paths, worst {min(slacks):8.1f} ps  {start}  ->  {end}")
    summary = len(lines)
    for tag in ("sta", "sta_light"):
        if timing[tag]["failing"]:
            say()
            say(f"Every failing endpoint of {tag}, worst path each")
            for start, end, slack in timing[tag]["failing"]:
                say(f"  {slack:8.1f}  {start}  ->  {end}")

    # Checks
    say()
    for failure in failures:
        say(f"FAIL: {failure}")
    say("synth: PASS" if not failures else "synth: FAILED")
    (out / "report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines[:summary]))
    if timing["sta"]["failing"] or timing["sta_light"]["failing"]:
        print(f"  (every failing endpoint is listed in {out / 'report.txt'})")
    print("\n".join(lines[-len(failures) - 1:]))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
