#!/usr/bin/env python3
"""Summary of the reports of one gatesyn run of kz_synth.tcl."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"

# Lines of a full path report
ENDPOINT = re.compile(rf"Endpoint (\S+), slack ({NUMBER})$")
STARTPOINT = re.compile(r"Startpoint (\S+), (?:rising|falling) edge of \S+$")
STEP = re.compile(rf"({NUMBER}\s+){{2}}[v^]\s+\d+(\s+{NUMBER}){{2}}\s+\S+(\s+->\s+\S+)?\s+\(\S+\)\s+\S+$")
SLACK = re.compile(rf"({NUMBER})\s+slack \((?:met|violated)\)$")
OTHER = re.compile(
    rf"delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net|{NUMBER}\s+{NUMBER}\s+input delay and latency"
    rf"|{NUMBER}\s+arrival at \S+ \(\S+\)|{NUMBER}\s+required|no path is named"
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or not path.read_text().strip():
        raise ReportError(f"{path.name} is missing or empty")
    return path.read_text().splitlines()


def worst_path(path):
    """The worst path of a full path report, in which every line must be understood."""
    paths = []
    for number, line in enumerate(read(path), 1):
        text = line.strip()
        if match := ENDPOINT.match(text):
            paths.append({"end": match[1], "slack": float(match[2]), "start": None, "depth": -1, "done": False})
        elif not text or OTHER.fullmatch(text):
            continue
        elif not paths:
            raise ReportError(f"{path.name}:{number}: '{text}' is outside a path")
        elif match := STARTPOINT.match(text):
            paths[-1]["start"] = match[1]
        elif STEP.match(text):
            paths[-1]["depth"] += 1
        elif (match := SLACK.match(text)) and abs(float(match[1]) - paths[-1]["slack"]) < 0.01:
            paths[-1]["done"] = True
        else:
            raise ReportError(f"{path.name}:{number}: cannot read '{text}'")
    if not paths or not all(item["start"] and item["depth"] >= 0 and item["done"] for item in paths):
        raise ReportError(f"{path.name} holds no complete path")
    return min(paths, key=lambda item: item["slack"])


def build(directory, top, seed, classes):
    text = "\n".join(read(directory / "results.rpt"))
    figures = []
    for name in ["cells", "registers", "area", "worst slack", "total negative slack"]:
        if not (match := re.search(rf"^{name}\s+({NUMBER})$", text, re.MULTILINE)):
            raise ReportError(f"results.rpt: no figure for {name} (none if nothing was timed)")
        figures.append(float(match[1]))
    cells, registers, area, wns, tns = figures

    units = {}
    for line in read(directory / "units.rpt"):
        if not re.fullmatch(r"\S+ \d+", line):
            raise ReportError(f"units.rpt: cannot read '{line}'")
        units[line.split()[0]] = int(line.split()[1])
    if "macros" not in units:
        raise ReportError("units.rpt: no macro count")
    macros = units.pop("macros")

    failing = 0
    for line in read(directory / "failing.rpt"):
        if match := re.fullmatch(rf"Endpoint \S+, slack ({NUMBER}), from \S+", line):
            failing += float(match[1]) < 0
        elif line != "no path is found":
            raise ReportError(f"failing.rpt: cannot read '{line}'")
    if (failing > 0) != (tns < 0):
        raise ReportError(f"failing.rpt gives {failing} failing endpoints, results.rpt a total negative slack of {tns}")

    worst = {name: worst_path(directory / f"paths_{name}.rpt") for name in ["worst"] + classes}
    # A block whose timed paths hold no logic (a macro wrapper) gets no layout estimate
    log = "\n".join(read(directory / "synth.log"))
    estimate = re.search(r"\[FLOW-040\] .*?the clock of (\d+) ps is (met with|missed by) (\d+) ps", log)
    if estimate:
        clock = f"clock {estimate[1]} ps"
        margin = f"{int(estimate[3]) * (1 if estimate[2] == 'met with' else -1)} ps"
    elif re.search(r"\[FLOW-040\] .*?no timed path has logic on it", log):
        clock = "no logic on a timed path"
        margin = "none"
    else:
        raise ReportError("synth.log: no layout estimate of the clock")

    summary = [("cells", f"{cells:.0f}"), ("registers", f"{registers:.0f}"), ("macros", macros),
               ("area", f"{area:.1f} um2"), ("worst setup slack", f"{wns:.1f} ps"),
               ("total negative slack", f"{tns:.1f} ps"), ("failing endpoints", failing),
               ("layout estimate slack", margin)]
    out = [f"Synthesis of {top}, ASAP7 slow corner, {clock}, seed {seed}", "", "Summary"]
    out += [f"  {name:22s} {value}" for name, value in summary]
    out += ["", "The slacks are timed with ideal clocks and wires by fan-out. The layout estimate",
            "adds wires by a rough placement, the clock tree and port buffers.", "", "Registers by unit"]
    out += [f"  {unit:12s} {count:7d}" for unit, count in sorted(units.items(), key=lambda item: item[0] == "top")]
    out += ["", "Worst paths (slack in ps, depth in cells after the launch)"]
    for name, path in worst.items():
        out.append(f"  {name:6s} {path['slack']:7.1f}  depth {path['depth']:3d}  {path['start']} -> {path['end']}")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--seed", default="0")
    parser.add_argument("--class", dest="classes", action="append", default=[])
    parser.add_argument("-o", "--output", type=Path, required=True)
    args = parser.parse_args()
    try:
        text = build(args.directory, args.top, args.seed, args.classes)
    except ReportError as error:
        print(f"kz_synth_report: {error}", file=sys.stderr)
        return 1
    args.output.write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
