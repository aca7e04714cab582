#!/usr/bin/env python3
"""Testbench copy for a routed block, with internal references moved to an RTL shadow."""

import argparse
import re
import sys


NETLIST_MARK = "@netlist@"


def find_instance(text, module):
    """Return the span, the instance name and its span for the first instance of module."""
    pattern = re.compile(
        r"^[ \t]*" + re.escape(module) + r"\s*(#\s*\((?:[^()]|\([^()]*\))*\))?\s*(\w+)\s*\(",
        re.M,
    )
    match = pattern.search(text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                end = text.index(";", index) + 1
                return match.start(), end, match.group(2), match.span(2)
    return None


def find_flops(netlist, name):
    """Return the flop of every bit of a register, bit 0 first, by the net names of the netlist."""
    regs = set(re.findall(r"^\s*reg\s+(\S+)\s*;", netlist, re.M))
    aliases = dict(re.findall(r"^\s*assign\s+(\S+)\s*=\s*(\S+)\s*;", netlist, re.M))
    bits = [int(bit) for bit in re.findall(r"^\s*(?:reg|wire)\s+\\" + re.escape(name)
                                            + r"\[(\d+)\]\s*;", netlist, re.M)]
    if not bits or sorted(bits) != list(range(max(bits) + 1)):
        sys.exit(f"gls-shadow: the netlist has no complete register {name} to force")
    flops = []
    for bit in range(max(bits) + 1):
        net = f"\\{name}[{bit}]"
        flop = net if net in regs else aliases.get(net)
        if flop not in regs:
            sys.exit(f"gls-shadow: net {net} of the netlist is not driven by a flop")
        flops.append(flop)
    return flops


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tb", required=True, help="unit testbench source")
    parser.add_argument("--module", required=True, help="block module that the netlist replaces")
    parser.add_argument("--shadow", required=True, help="module name of the RTL shadow")
    parser.add_argument("--netlist", required=True, help="flattened netlist, for forced flops")
    parser.add_argument("--out", required=True, help="testbench copy to write")
    args = parser.parse_args()

    with open(args.tb, encoding="utf-8") as handle:
        text = handle.read()
    found = find_instance(text, args.module)
    if found is None:
        sys.exit(f"gls-shadow: no instance of {args.module} in {args.tb}")
    start, end, instance, (name_start, name_end) = found

    # Find the references into the instance
    reference = re.compile(r"\b" + re.escape(instance) + r"\.(?=[A-Za-z_])")
    names = sorted(set(re.findall(r"\b" + re.escape(instance) + r"\.([\w.]+)", text)))
    if not names:
        print(f"gls-shadow: {args.tb} has no reference into {instance}, copied unchanged")
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(text)
        return

    # Instantiate the shadow beside the netlist on the same inputs, its outputs left open
    shadow = text[start:name_start].replace(args.module, args.shadow, 1)
    shadow += "u_gls_shadow" + text[name_end:end]
    shadow = re.sub(r"(\.o_\w+\s*)\([^()]*\)", r"\1()", shadow)

    # Force a register in the shadow and in the netlist flops of the same name, bit by bit
    with open(args.netlist, encoding="utf-8") as handle:
        netlist = handle.read()
    forced = {}
    statement = re.compile(r"\b(force|release)\s+" + re.escape(instance)
                           + r"\.(\w+)\s*(?:=\s*([^;]+))?;")

    def expand(match):
        kind, name, value = match.groups()
        if name not in forced:
            forced[name] = find_flops(netlist, name)
        flops = [f"{NETLIST_MARK}.{flop} " for flop in forced[name]]
        if kind == "force":
            lines = [f"gls_force_{name} = {value.strip()};",
                     f"force u_gls_shadow.{name} = {value.strip()};"]
            lines += [f"force {flop}= gls_force_{name}[{bit}];" for bit, flop in enumerate(flops)]
        else:
            lines = [f"release u_gls_shadow.{name};"] + [f"release {flop};" for flop in flops]
        return "begin " + " ".join(lines) + " end"

    head = statement.sub(expand, text[:start])
    tail = statement.sub(expand, text[end:])
    body = reference.sub("u_gls_shadow.", head) + text[start:end]
    body += "\n\n  // RTL shadow of the routed block for the internal references\n"
    for name, flops in forced.items():
        body += f"  logic [{len(flops) - 1}:0] gls_force_{name};\n"
    body += "  " + shadow.strip() + "\n"
    body += reference.sub("u_gls_shadow.", tail)
    body = body.replace(NETLIST_MARK, instance)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(body)
    print(f"gls-shadow: {len(names)} references into {instance} read the RTL shadow: "
          + " ".join(names))
    for name, flops in forced.items():
        print(f"gls-shadow: force and release of {name} also act on its {len(flops)} netlist flops")


if __name__ == "__main__":
    main()
