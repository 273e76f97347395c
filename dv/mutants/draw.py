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
    "rtl/link": "unit_link_monitor",
    "rtl/linklayer": "link_random_1",
    "rtl/allreduce": "ar_random_1",
}

# Files whose own unit test is not their folder's
FILE_TESTS = {
    "rtl/reconfig/kz_mailbox.sv": "unit_mailbox",
    "rtl/input/kz_route_minimal.sv": "unit_route_minimal",
    "rtl/linklayer/kz_ll_regs.sv": "link_regs",
    "rtl/linklayer/kz_ll_rx.sv": "unit_ll_rx",
    "rtl/allreduce/kz_ar_regs.sv": "ar_regs",
    "rtl/allreduce/kz_ar_reduce.sv": "unit_ar_reduce",
    "rtl/allreduce/kz_ar_reduce_fp.sv": "unit_ar_reduce",
    "rtl/allreduce/kz_ar_port.sv": "ar_host_load",
    "rtl/allreduce/kz_ar_pkt_buf.sv": "ar_host_load",
    "rtl/allreduce/kz_ar_sched_flood.sv": "ar_err_flood_halt",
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


def candidates(root, files=None):
    rows = []
    for folder, test in UNITS.items():
        path = os.path.join(root, folder)
        for name in sorted(os.listdir(path)):
            if not name.endswith(".sv"):
                continue
            rel = os.path.join(folder, name)
            if files is not None and rel not in files:
                continue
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


FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]
TITLE = "# Deliberate test bugs: run.sh applies each row to a copy of the tree, never to the design\n"


def read_rows(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def follow(root, table):
    """Move each row whose line no longer reads as its old text to the one line that does.

    Lines are compared with their runs of spaces taken as one. A row whose old text is
    missing or found more than once stays where it is and is printed as gone: its fault
    then goes by hand onto the line that now does its job, and the row leaves the table
    only if that logic has left the design."""
    rows = read_rows(table)
    gone = []
    for row in rows:
        path = os.path.join(root, row["file"])
        lines = []
        if os.path.exists(path):
            with open(path) as source:
                lines = [" ".join(text.split()) for text in source.read().splitlines()]
        number = int(row["line"])
        old = " ".join(row["old"].split())
        if lines[number - 1:number] == [old]:
            continue
        places = [index for index, text in enumerate(lines, 1) if text == old]
        if len(places) == 1:
            print("%s moved: %s:%d -> %d" % (row["id"], row["file"], number, places[0]))
            row["line"] = str(places[0])
            if lines[places[0] - 1] != row["old"]:
                print("%s: the spacing of its line changed, its old and new text need the new spacing"
                      % row["id"])
        else:
            found = "not found" if not places else "found at lines " + ", ".join(map(str, places))
            print("%s gone: %s:%d, old text %s" % (row["id"], row["file"], number, found))
            gone.append(row)
    with open(table, "w", newline="") as handle:
        handle.write(TITLE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print("followed %d rows: %d gone" % (len(rows), len(gone)))
    return 1 if gone else 0


def pick_spread(rows, order, count, kind_only):
    """Half control, half data, spread over the unit folders."""
    wanted = {"control": count - count // 2, "data": count // 2}
    if kind_only:
        wanted = {kind_only: count}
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
    return picked


def pick_files(rows, order, files, per_file):
    """About per_file rows from each named file, half of all of them control."""
    total = per_file * len(files)
    wanted = {"control": total - total // 2, "data": total // 2}
    queues = {(rel, kind): [rows[index] for index in order
                            if rows[index][0] == rel and rows[index][2] == kind]
              for rel in files for kind in wanted}
    quota = {rel: {"control": per_file - per_file // 2, "data": per_file // 2} for rel in files}

    # A file short of one kind gives those rows to the other kind
    for rel in files:
        for kind, other in (("control", "data"), ("data", "control")):
            short = min(quota[rel][kind] - len(queues[rel, kind]),
                        len(queues[rel, other]) - quota[rel][other])
            if short > 0:
                quota[rel][kind] -= short
                quota[rel][other] += short
        for kind in wanted:
            quota[rel][kind] = min(quota[rel][kind], len(queues[rel, kind]))

    # Rows a file cannot give go to other files, taken in the order of their first drawn
    # line, and then the half-control rule moves rows between kinds where lines are spare
    file_order = []
    for index in order:
        if rows[index][0] not in file_order:
            file_order.append(rows[index][0])

    def behind(kind):
        return wanted[kind] - sum(quota[name][kind] for name in files)

    for rel in file_order:
        for kind in sorted(wanted, key=behind, reverse=True):
            if sum(behind(name) for name in wanted) <= 0:
                break
            if sum(quota[rel].values()) <= per_file and len(queues[rel, kind]) > quota[rel][kind]:
                quota[rel][kind] += 1
    for kind, other in (("control", "data"), ("data", "control")):
        for rel in file_order:
            if behind(kind) <= 0:
                break
            if len(queues[rel, kind]) > quota[rel][kind] and quota[rel][other] > 0:
                quota[rel][kind] += 1
                quota[rel][other] -= 1

    picked = []
    for rel in files:
        for kind in wanted:
            picked += queues[rel, kind][:quota[rel][kind]]
        if sum(quota[rel].values()) < per_file:
            print("%s: %d rows, the rest drawn from the other files" %
                  (rel, sum(quota[rel].values())))
    return picked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=os.environ.get("KZ_ROOT", "."))
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw only this kind, to replace rows that left the table")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these RTL files, --per-file rows from each")
    parser.add_argument("--per-file", type=int, default=2)
    parser.add_argument("--follow", action="store_true",
                        help="only move rows to the one line that now holds their old text")
    args = parser.parse_args()

    table = os.path.join(args.root, args.table)
    if args.follow:
        return follow(args.root, table)
    existing = read_rows(table)
    taken = {(row["file"], int(row["line"])) for row in existing}

    if args.files:
        unknown = [rel for rel in args.files
                   if os.path.dirname(rel) not in UNITS or not os.path.exists(os.path.join(args.root, rel))]
        if unknown:
            print("not an RTL file of a unit: " + " ".join(unknown))
            return 1
    rows = [row for row in candidates(args.root, args.files) if (row[0], row[1]) not in taken]
    scratch = os.path.join(os.environ.get("BUILD_DIR", "build"), "mutants")
    os.makedirs(scratch, exist_ok=True)
    order = shuffled(len(rows), args.seed + len(existing), scratch)

    if args.files:
        count = args.per_file * len(args.files)
        picked = pick_files(rows, order, args.files, args.per_file)
    else:
        count = args.count
        picked = pick_spread(rows, order, count, args.kind)

    used_ids = [row["id"] for row in existing]
    used_ids += [row["id"] for row in read_rows(os.path.join(os.path.dirname(table), "removed.tsv"))]
    next_id = max([int(name[1:]) for name in used_ids] + [0]) + 1
    write_header = not existing
    with open(table, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if write_header:
            handle.write(TITLE)
            writer.writeheader()
        for rel, number, kind, test in picked:
            with open(os.path.join(args.root, rel)) as source:
                old = source.read().splitlines()[number - 1]
            writer.writerow({"id": "M%02d" % next_id, "file": rel, "line": number, "kind": kind,
                             "old": old.strip(), "new": mutate(old).strip(), "test": test})
            next_id += 1
    print("drew %d mutants into %s" % (len(picked), table))
    return 0 if len(picked) == count else 1


if __name__ == "__main__":
    sys.exit(main())
