#!/usr/bin/env python3
# Record decoder

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from apv_records import format_beats, parse_line, read_records  # noqa: E402


def _hex(text):
    value = int(text.lower().removeprefix("0x").replace("_", ""), 16)
    if value >> 64:
        raise ValueError(f"{text}: wider than 64 bits")
    return value


def show_difference(expected_path, actual_path, context=3):
    expected = read_records(expected_path)
    actual = read_records(actual_path)
    for number in range(max(len(expected), len(actual))):
        wanted = expected[number] if number < len(expected) else None
        found = actual[number] if number < len(actual) else None
        if wanted == found:
            continue

        # Print the records before the difference and both sides of it
        print(f"first difference at record {number} ({len(expected)} expected, {len(actual)} actual)")
        for before in range(max(0, number - context), number):
            print(f"{before:6d}:   {format_beats(*expected[before])}")
        print(f"{number:6d}: expected {format_beats(*wanted) if wanted else 'no record'}")
        print(f"{number:6d}: actual   {format_beats(*found) if found else 'no record'}")
        return 1
    print(f"{len(expected)} records match")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Print Arua-PTV records in readable form.")
    parser.add_argument(
        "items",
        nargs="*",
        help="record files (expected.txt format) or pairs of 16-digit hex beats; stdin when empty",
    )
    parser.add_argument("--first", type=int, default=0, help="first record number to print")
    parser.add_argument("--count", type=int, default=None, help="number of records to print")
    parser.add_argument("--diff", nargs=2, metavar=("EXPECTED", "ACTUAL"), help="show the first difference")
    args = parser.parse_args()

    if args.diff:
        sys.exit(show_difference(*args.diff))

    # Collect records from files, hex pairs or stdin
    records = []
    items = list(args.items)
    if not items:
        for line in sys.stdin:
            if line.strip():
                records.append(parse_line(line))
    while items:
        item = items.pop(0)
        if os.path.exists(item):
            records.extend(read_records(item))
        elif items:
            records.append((_hex(item), _hex(items.pop(0))))
        else:
            parser.error(f"{item}: neither a file nor a beat pair")

    # Print the chosen window
    last = len(records) if args.count is None else min(len(records), args.first + args.count)
    for number in range(args.first, last):
        beat0, beat1 = records[number]
        print(f"{number:6d}: {format_beats(beat0, beat1)}")


if __name__ == "__main__":
    main()
