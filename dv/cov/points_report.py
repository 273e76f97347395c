#!/usr/bin/env python3
"""Cover points of the network and link testbenches, from Verilator coverage data files"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
# Written by --list from the data of a coverage build, after any change of the covergroups
POINTS = os.path.join(HERE, "points", "points.txt")
KNOWN = os.path.join(HERE, "points", "known.txt")
PREFIX = "__vlAnonCG_"


def fields(key):
    # Verilator separates the key's fields with \x01 and a field's name from its value with \x02
    result = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            result[name] = value
    return result


def point_name(hierarchy):
    parts = hierarchy.split(".")
    if len(parts) < 3:
        return None
    group, point, name = parts[-3:]
    if group.startswith(PREFIX):
        group = group[len(PREFIX):]
    return f"{group}.{point}.{name}"


def read_data(paths, errors):
    counts = {}
    for path in paths:
        try:
            with open(path, encoding="latin-1") as data:
                lines = data.read().splitlines()
        except OSError as error:
            errors.append(f"{path}: cannot read ({error.strerror})")
            continue
        found = 0
        for number, line in enumerate(lines, 1):
            if not line or line.startswith("#"):
                continue
            head, _, tail = line.rpartition("' ")
            if not line.startswith("C '") or not tail.strip().isdigit():
                errors.append(f"{path}:{number}: unparsed line")
                continue
            entry = fields(head[3:])
            if entry.get("t") != "covergroup":
                continue
            name = point_name(entry.get("h", ""))
            if name is None:
                errors.append(f"{path}:{number}: cover point without a hierarchy")
                continue
            counts[name] = counts.get(name, 0) + int(tail)
            found += 1
        if found == 0:
            errors.append(f"{path}: no covergroup data (built without --coverage-user?)")
    return counts


def read_list(path, errors, with_reason):
    entries = {}
    try:
        with open(path, encoding="utf-8") as listing:
            lines = listing.read().splitlines()
    except OSError as error:
        errors.append(f"{path}: cannot read ({error.strerror})")
        return entries
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if with_reason and not reason.strip():
            errors.append(f"{path}:{number}: {name} has no reason")
        if name in entries:
            errors.append(f"{path}:{number}: {name} listed twice")
        entries[name] = reason.strip()
    return entries


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", nargs="+", help="Verilator coverage data file (.dat)")
    parser.add_argument("--list", action="store_true", help="print the points found in the data")
    parser.add_argument("--points", default=POINTS, help="list of the cover points")
    parser.add_argument("--known", default=KNOWN, help="points not expected to be hit, with reasons")
    args = parser.parse_args()

    errors = []
    counts = read_data(args.data, errors)
    if args.list:
        for name in sorted(counts):
            print(name)
        for error in errors:
            print(f"error: {error}", file=sys.stderr)
        return 1 if errors else 0

    points = read_list(args.points, errors, with_reason=False)
    known = read_list(args.known, errors, with_reason=True)
    for name in known:
        if name not in points:
            errors.append(f"{os.path.basename(args.known)} names {name}, which is no cover point")
    for name in sorted(counts):
        if name not in points:
            errors.append(f"{name} is in the data but not in {os.path.basename(args.points)} "
                          f"(regenerate it with --list)")

    hit = failed = waived = absent = 0
    for name in points:
        if name not in counts:
            status = "missing"
            absent += 1
        elif counts[name] > 0:
            status = "hit"
            hit += 1
        else:
            status = "not hit"
        count = counts.get(name, 0)
        if status == "hit":
            note = "  (in known.txt, remove it there)" if name in known else ""
            print(f"hit      {count:8d}  {name}{note}")
        elif name in known:
            waived += 1
            print(f"{status:8s} {count:8d}  {name}  known: {known[name]}")
        else:
            failed += 1
            print(f"{status:8s} {count:8d}  {name}")
    for error in errors:
        print(f"error: {error}")

    passed = failed == 0 and not errors
    print(f"cover points: {len(points)} listed, {hit} hit, {len(points) - hit - absent} not hit, "
          f"{absent} missing from the data ({waived} of these known), {len(errors)} errors: "
          f"{'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
