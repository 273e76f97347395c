#!/usr/bin/env python3
"""Layout summary of the router or the link layer: slack at both corners, boundary slacks, routing, DRC, cells and area."""

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGNS = ("kz_router", "kz_link")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Kinds of boundary path in the order of the report, with their names in it. A block may
# have no path from an input to an output, but every block has the other three kinds, and
# reset-to-output paths are missing only if the clear-to-output arcs were left out.
BOUNDARY = (
    ("input-register", "input to register"),
    ("register-output", "register to output"),
    ("input-output", "input to output"),
    ("reset-output", "reset to output"),
)
OPTIONAL_BOUNDARY = ("input-output",)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


# Slack of each corner, boundary slacks and the unrouted nets, written by the final report hook
def read_signoff(path):
    slack = {}
    boundary = {}
    figures = {}
    kinds = "|".join(kind for kind, _ in BOUNDARY)
    for number, line in enumerate(read(path), 1):
        match = re.fullmatch(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)", line)
        if match:
            corner, check, worst, total = match.groups()
            slack[corner, check] = (float(worst), float(total))
            continue
        match = re.fullmatch(rf"boundary (\w+) (setup|hold) ({kinds}) (-?[\d.]+|none)", line)
        if match:
            corner, check, kind, worst = match.groups()
            if worst == "none" and kind not in OPTIONAL_BOUNDARY:
                raise ReportError(f"{path}:{number}: no {kind} path: {line}")
            boundary[corner, check, kind] = None if worst == "none" else float(worst)
            continue
        match = re.fullmatch(r"(unrouted|routed) (\d+)", line)
        if match:
            figures[match.group(1)] = int(match.group(2))
            continue
        raise ReportError(f"{path}:{number}: cannot read: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack at {corner}")
            for kind, _ in BOUNDARY:
                if (corner, check, kind) not in boundary:
                    raise ReportError(f"{path}: no {kind} {check} slack at {corner}")
    for key in ("unrouted", "routed"):
        if key not in figures:
            raise ReportError(f"{path}: no line '{key}'")
    if (figures["unrouted"] == 0) != (figures["routed"] == 1):
        raise ReportError(f"{path}: {figures['unrouted']} unrouted nets, but routed is {figures['routed']}")
    return slack, boundary, figures["unrouted"]


# Cell table and design area of the final report
def read_final_log(path):
    lines = read(path)
    cells = None
    area = None
    for index, line in enumerate(lines):
        if line.startswith("Cell type report:"):
            cells = {}
            for number, row in enumerate(lines[index + 1:], index + 2):
                match = re.fullmatch(r"  (\S.*?)\s+(\d+)\s+([\d.]+)", row)
                if not match:
                    raise ReportError(f"{path}:{number}: cannot read cell table row: {row}")
                cells[match.group(1)] = int(match.group(2))
                if match.group(1) == "Total":
                    break
            total = cells.pop("Total", None)
            if total is None:
                raise ReportError(f"{path}: cell table has no total")
            if sum(cells.values()) != total:
                raise ReportError(f"{path}: cell table rows add up to {sum(cells.values())}, total says {total}")
            for kind in ("Fill cell", "Tap cell", "Sequential cell", "Macro"):
                if kind not in cells:
                    raise ReportError(f"{path}: cell table has no row '{kind}'")
        match = re.fullmatch(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", line)
        if match:
            area = (float(match.group(1)), float(match.group(2)))
    if cells is None:
        raise ReportError(f"{path}: no cell table")
    if area is None:
        raise ReportError(f"{path}: no design area")
    return cells, area


# Violations left by the detailed router, from its log and its DRC report
def read_drc(log_path, drc_path):
    counts = []
    for line in read(log_path):
        match = re.search(r"Number of violations = (\d+)", line)
        if match:
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{log_path}: no violation count")
    count = counts[-1]
    if drc_path.is_file():
        listed = 0
        for number, line in enumerate(read(drc_path), 1):
            if line.startswith("violation type:"):
                listed += 1
            elif not re.match(r"\s+(srcs:|congestion information:|bbox =|comment:)", line) and line.strip():
                raise ReportError(f"{drc_path}:{number}: cannot read: {line}")
        if listed != count:
            raise ReportError(f"{drc_path}: lists {listed} violations, the router counted {count}")
    elif count != 0:
        raise ReportError(f"{drc_path}: missing, with {count} violations counted")
    return count


def read_time(path):
    lines = read(path)
    match = re.fullmatch(r"layout: exit (\d+) after (\d+) s", lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path}: cannot read: {lines}")
    return int(match.group(1)), int(match.group(2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flow", type=Path, help="work folder of the flow")
    parser.add_argument("--design", choices=DESIGNS, default="kz_router", help="top module of the layout")
    parser.add_argument("--time", type=Path, help="run time line of the layout")
    parser.add_argument("-o", "--output", type=Path, required=True)
    args = parser.parse_args()

    tail = Path(PLATFORM) / args.design / "base"
    reports = args.flow / "reports" / tail
    logs = args.flow / "logs" / tail
    try:
        slack, boundary, unrouted = read_signoff(reports / "6_signoff.rpt")
        cells, (area, utilization) = read_final_log(logs / "6_report.log")
        drc = read_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
        run = read_time(args.time) if args.time else None
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    checks = []
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slack[corner, check]
            checks.append((f"{check} slack {corner} (ps), worst / total", f"{worst:.2f} / {total:.2f}", worst >= 0))
    for kind, name in BOUNDARY:
        for check in CHECKS:
            values = [boundary[corner, check, kind] for corner in CORNERS]
            text = " / ".join("none" if value is None else f"{value:.2f}" for value in values)
            passed = all(value is None or value >= 0 for value in values)
            checks.append((f"{name} {check} (ps), {' / '.join(CORNERS)}", text, passed))
    checks.append(("unrouted nets", str(unrouted), unrouted == 0))
    checks.append(("router DRC violations", str(drc), drc == 0))

    lines = [f"Layout of {args.design}", f"{'Figure':44} {'Value':>22}  Result"]
    for name, value, passed in checks:
        lines.append(f"{name:44} {value:>22}  {'pass' if passed else 'FAIL'}")
    logic = sum(cells.values()) - cells["Fill cell"] - cells["Tap cell"]
    lines.append(f"{'cells, fill and tap cells left out':44} {logic:>22}")
    lines.append(f"{'registers':44} {cells['Sequential cell']:>22}")
    lines.append(f"{'macros':44} {cells['Macro']:>22}")
    lines.append(f"{'area (um^2, macros included)':44} {area:>22.0f}")
    lines.append(f"{'utilization (%)':44} {utilization:>22.0f}")
    if run:
        lines.append(f"{'layout run time (s)':44} {run[1]:>22}")
    failed = [name for name, _, passed in checks if not passed]
    lines.append("PASS layout" if not failed else f"FAIL layout: {', '.join(failed)}")

    text = "\n".join(lines) + "\n"
    args.output.write_text(text)
    print(text, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
