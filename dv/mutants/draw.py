#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table."""
import argparse
import csv
import os
import random
import re
import subprocess
import sys

# Unit folders and the unit test that owns each
UNITS = {
    "rtl/input": "unit_input_port",
    "rtl/route": "unit_route_lookup",
    "rtl/reconfig": "unit_reconfig",
    "rtl/alloc": "unit_allocator",
    "rtl/xbar": "unit_output_port",
    "rtl/local": "unit_local_if",
    "rtl/regs": "unit_regs",
}

# Files whose own unit test is not their folder's
FILE_TESTS = {
    "rtl/reconfig/kz_mailbox.sv": "unit_mailbox",
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|gnt|grant|credit|req|busy|owner|ptr|count|"
    r"full|empty|push|pop|enable|live|head|tail|lock|hold|take|recover|done|error)\w*",
    re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|input|output|parameter|localparam|import|module|endmodule|"
                  r"typedef|logic|function|endfunction|`|a_\w+\s*:|assert|assume|cover)")


def candidates(root):
    rows = []
    for folder, test in UNITS.items():
        path = os.path.join(root, folder)
        for name in sorted(os.listdir(path)):
            if not name.endswith(".sv"):
                continue
            rel = os.path.join(folder, name)
            owner = FILE_TESTS.get(rel, test)
            in_checks = False
            with open(os.path.join(root, rel)) as handle:
                for number, text in enumerate(handle, 1):
                    if "`ifndef SYNTHESIS" in text:
                        in_checks = True
                    if in_checks:
                        if "`endif" in text:
                            in_checks = False
                        continue
                    # Loop headers and generate conditions are structure, not logic
                    if re.search(r"\bfor\s*\(|\)\s*begin\s*:\s*g_", text):
                        continue
                    if SKIP.match(text) or "rst_ni" in text or ("=" not in text and "if" not in text):
                        continue
                    if mutate(text) is None:
                        continue
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    rows.append((rel, number, kind, owner))
    return rows


def mutate(text):
    body = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, body)
        if match:
            start, end = match.span()
            return body[:start] + replacement + body[end:] + text[len(body):]
    return None


def shuffled(count, seed, scratch):
    """Order of the candidate indices, drawn by shuf from a byte stream fixed by the seed."""
    source = os.path.join(scratch, "mutant_random_source")
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    out = subprocess.run(["shuf", "-i", "0-%d" % (count - 1), "--random-source=" + source],
                         capture_output=True, check=True, text=True)
    return [int(value) for value in out.stdout.split()]


def follow(root, table):
    """Move each row to the line that now holds its old text; a row whose text is gone leaves
    the table for removed.tsv."""
    with open(table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    fields = ["id", "file", "line", "kind", "old", "new", "test"]
    kept, gone = [], []
    for row in rows:
        with open(os.path.join(root, row["file"])) as source:
            lines = [text.strip() for text in source.read().splitlines()]
        if lines[int(row["line"]) - 1:int(row["line"])] == [row["old"]]:
            kept.append(row)
        elif row["old"] in lines:
            # The same text at several places: the one nearest the old line
            places = [number for number, text in enumerate(lines, 1) if text == row["old"]]
            row["line"] = str(min(places, key=lambda number: abs(number - int(row["line"]))))
            kept.append(row)
        else:
            gone.append(row)
    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(kept)
    removed = os.path.join(os.path.dirname(table), "removed.tsv")
    with open(removed, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields + ["reason"], delimiter="\t",
                                lineterminator="\n")
        for row in gone:
            writer.writerow(dict(row, reason="line gone: the logic was rewritten"))
    print("followed %d rows, %d left the table" % (len(kept), len(gone)))
    return [(row["id"], row["kind"]) for row in gone]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=os.environ.get("KZ_ROOT", "."))
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw only this kind, to replace rows that left the table")
    parser.add_argument("--follow", action="store_true",
                        help="only move rows to their text's new line, dropping rows whose line is gone")
    args = parser.parse_args()

    table = os.path.join(args.root, args.table)
    if args.follow:
        follow(args.root, table)
        return 0
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], int(row["line"])) for row in existing}

    rows = [row for row in candidates(args.root) if (row[0], row[1]) not in taken]
    scratch = os.path.join(os.environ.get("BUILD_DIR", "build"), "mutants")
    os.makedirs(scratch, exist_ok=True)
    order = shuffled(len(rows), args.seed + len(existing), scratch)

    # Half control, half data, spread over the units
    wanted = {"control": args.count - args.count // 2, "data": args.count // 2}
    if args.kind:
        wanted = {args.kind: args.count}
    picked = []
    for kind, per_kind in wanted.items():
        per_unit = -(-per_kind // len(UNITS)) + 1
        used = {}
        for index in order:
            rel, number, row_kind, test = rows[index]
            unit = os.path.dirname(rel)
            if row_kind != kind or used.get(unit, 0) >= per_unit:
                continue
            if sum(used.values()) == per_kind:
                break
            used[unit] = used.get(unit, 0) + 1
            picked.append(rows[index])

    fields = ["id", "file", "line", "kind", "old", "new", "test"]
    removed = os.path.join(os.path.dirname(table), "removed.tsv")
    used_ids = [row["id"] for row in existing]
    if os.path.exists(removed):
        with open(removed) as handle:
            used_ids += [row["id"] for row in csv.DictReader(handle, delimiter="\t")]
    next_id = max([int(name[1:]) for name in used_ids] + [0]) + 1
    write_header = not existing
    with open(table, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        if write_header:
            writer.writeheader()
        for rel, number, kind, test in picked:
            with open(os.path.join(args.root, rel)) as source:
                old = source.read().splitlines()[number - 1]
            writer.writerow({"id": "M%02d" % next_id, "file": rel, "line": number, "kind": kind,
                             "old": old.strip(), "new": mutate(old).strip(), "test": test})
            next_id += 1
    print("drew %d mutants into %s" % (len(picked), table))
    return 0 if len(picked) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
