#!/usr/bin/env python3
"""Summarize the reports of one gatesyn run of kz_synth.tcl into report.txt."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"

# Units of the router, by the last name of their top-level instance
ROUTER_UNITS = [
    "u_in",
    "u_lookup",
    "u_alloc",
    "u_xbar",
    "u_out",
    "u_local",
    "u_regs",
    "u_reconfig",
    "u_table",
]

# Path classes that the design review asked to be timed
CHECKS = [
    (
        "R6",
        "VC allocation with the output pick and speculative switch allocation",
    ),
    ("R7", "route compute and lookup arbitration"),
    ("XBAR", "FIFO read, crossbar and header rewrite into the output register"),
]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path.name} is empty")
    return text


def field(text, name, source):
    match = re.search(rf"^{name}\s+({NUMBER}|none)\b", text, re.MULTILINE)
    if not match:
        raise ReportError(f"{source}: no '{name}' line")
    if match.group(1) == "none":
        raise ReportError(f"{source}: '{name}' is none, so nothing was timed")
    return float(match.group(1))


def parse_results(directory):
    text = read(directory / "results.rpt")
    return {
        "cells": int(field(text, "cells", "results.rpt")),
        "registers": int(field(text, "registers", "results.rpt")),
        "area": field(text, "area", "results.rpt"),
        "wns": field(text, "worst slack", "results.rpt"),
        "tns": field(text, "total negative slack", "results.rpt"),
        "design_area": field(read(directory / "area.rpt"), "area", "area.rpt"),
    }


def parse_units(directory):
    lines = read(directory / "units.rpt").splitlines()
    if lines[0].split() != ["unit", "registers"]:
        raise ReportError("units.rpt: unexpected header")
    units = {}
    macros = None
    for line in lines[1:]:
        words = line.split()
        if len(words) == 2 and words[0] == "macros":
            macros = int(words[1])
        elif len(words) == 2:
            units[words[0]] = int(words[1])
        else:
            raise ReportError(f"units.rpt: cannot read '{line}'")
    if macros is None:
        raise ReportError("units.rpt: the macro count is missing")
    return units, macros


def parse_classes(directory, names):
    """Cells of each class cone, as listed by the synthesis script."""
    classes = {}
    for name in names:
        path = directory / f"class_{name}.txt"
        if not path.is_file():
            raise ReportError(f"{path.name} is missing")
        classes[name] = set(path.read_text().split())
        if not classes[name]:
            raise ReportError(f"{path.name} lists no cell")
    return classes


# One line of a full path report: delay, time, edge, fan-out, load, slew, pins, cell, net
STEP = re.compile(
    rf"^\s*({NUMBER})\s+({NUMBER})\s+([v^])\s+(\d+)\s+({NUMBER})\s+({NUMBER})\s+"
    r"(\S+)(?:\s+->\s+(\S+))?\s+\((\S+)\)\s+(\S+)\s*$"
)
ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
HEADER = re.compile(r"^\s*delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
INPUT_DELAY = re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+input delay and latency$")
ARRIVAL = re.compile(rf"^\s*({NUMBER})\s+arrival at (\S+) \((\S+)\)$")
REQUIRED = re.compile(rf"^\s*({NUMBER})\s+required$")
SLACK = re.compile(rf"^\s*({NUMBER})\s+slack \((met|violated)\)$")


def parse_paths(directory):
    """Return {section: [path, ..]}; every line must be understood."""
    sections = {}
    empty = set()
    current = None
    path = None
    for number, line in enumerate(read(directory / "paths.rpt").splitlines(), 1):
        where = f"paths.rpt:{number}"
        if line.startswith("### "):
            current = line[4:].strip()
            sections[current] = []
            path = None
            continue
        if current is None:
            raise ReportError(f"{where}: text before the first section")
        if not line.strip():
            continue
        if line.strip() == "no path is named":
            empty.add(current)
            continue
        match = ENDPOINT.match(line)
        if match:
            path = {
                "end": match.group(1),
                "slack": float(match.group(2)),
                "start": None,
                "steps": [],
                "required": None,
                "arrival": None,
            }
            sections[current].append(path)
            continue
        if path is None:
            raise ReportError(f"{where}: cannot read '{line.strip()}'")
        match = STARTPOINT.match(line)
        if match:
            path["start"] = match.group(1)
            continue
        if HEADER.match(line) or INPUT_DELAY.match(line):
            continue
        match = STEP.match(line)
        if match:
            path["steps"].append(
                {
                    "delay": float(match.group(1)),
                    "time": float(match.group(2)),
                    "pin": match.group(7),
                    "cell": match.group(9),
                }
            )
            continue
        match = ARRIVAL.match(line)
        if match:
            path["arrival"] = float(match.group(1))
            path["end_cell"] = match.group(3)
            continue
        match = REQUIRED.match(line)
        if match:
            path["required"] = float(match.group(1))
            continue
        match = SLACK.match(line)
        if match:
            if abs(float(match.group(1)) - path["slack"]) > 0.01:
                raise ReportError(f"{where}: slack differs from its endpoint line")
            continue
        raise ReportError(f"{where}: cannot read '{line.strip()}'")
    if "design" not in sections or "end" not in sections:
        raise ReportError("paths.rpt: the design section or the end mark is missing")
    for name, paths in sections.items():
        if name != "end" and not paths and name not in empty:
            raise ReportError(f"paths.rpt: section '{name}' holds neither a path nor a note")
        for item in paths:
            if item["start"] is None or item["arrival"] is None or not item["steps"]:
                raise ReportError(f"paths.rpt: a path in '{name}' is incomplete")
    if not sections["design"]:
        raise ReportError("paths.rpt: no timed path in the design")
    return sections


def instance_of(pin):
    """The cell of a pin such as g_in[1].u_in.count_q[2]$_DFF_PN0_/D."""
    return pin.rsplit("/", 1)[0]


def unit_of(cell):
    """The first instance called u_* in the path of a cell, as in the synthesis script."""
    for level in cell.split(".")[:-1]:
        if level.startswith("u_"):
            return level
    return "top"


def annotate(path, classes):
    path["depth"] = len(path["steps"]) - 1
    if path["steps"][0]["cell"] == "port":
        path["start_unit"] = "port"
    else:
        path["start_unit"] = unit_of(instance_of(path["start"]))
    if path["end_cell"] == "port":
        path["end_unit"] = "port"
    else:
        path["end_unit"] = unit_of(instance_of(path["end"]))
    cells = {instance_of(step["pin"]) for step in path["steps"][1:]}
    path["classes"] = {name for name, cone in classes.items() if cells & cone}
    path["ends_at_macro"] = path["end_cell"].startswith("fakeram")
    return path


def classify(path):
    """Design-review classes of a path of the router."""
    found = set()
    if "R6" in path["classes"]:
        found.add("R6")
    if (
        "R7" in path["classes"]
        or path["ends_at_macro"]
        or path["start_unit"] in ("u_lookup", "u_table") and path["end_unit"] == "u_in"
    ):
        found.add("R7")
    if (
        path["end_unit"] == "u_out"
        and path["start_unit"] in ("u_in", "u_alloc")
        and "R6" not in path["classes"]
    ):
        found.add("XBAR")
    return found


def flow_estimate(directory):
    log = directory / "synth.log"
    if not log.is_file():
        raise ReportError("synth.log is missing")
    match = re.search(
        r"\[FLOW-040\] .*?the clock of (\d+) ps is (met with|missed by) (\d+) ps",
        log.read_text(),
    )
    if not match:
        raise ReportError("synth.log: no estimate of the clock")
    period = int(match.group(1))
    margin = int(match.group(3))
    return period, margin if match.group(2) == "met with" else -margin


def describe(path):
    return (
        f"{path['slack']:9.1f}  depth {path['depth']:3d}  "
        f"{path['start']} -> {path['end']}"
    )


def detail(path):
    lines = [
        f"  start {path['start']} ({path['start_unit']})",
        f"  end   {path['end']} ({path['end_unit']}, {path['end_cell']})",
        f"  arrival {path['arrival']:.1f} ps, required {path['required']:.1f} ps, "
        f"slack {path['slack']:.1f} ps, {path['depth']} cells after the launch",
    ]
    for step in path["steps"]:
        lines.append(f"    {step['delay']:8.1f} {step['time']:9.1f}  {step['cell']:28s} {step['pin']}")
    return lines


def build(directory, top, require_checks):
    results = parse_results(directory)
    units, macros = parse_units(directory)
    sections = parse_paths(directory)
    names = sorted(path.stem[len("class_"):] for path in directory.glob("class_*.txt"))
    if require_checks:
        names = sorted(set(names) | {"R6", "R7"})
    classes = parse_classes(directory, names)
    period, estimate = flow_estimate(directory)

    if top == "kz_router":
        absent = [unit for unit in ROUTER_UNITS if unit not in units and unit != "u_xbar"]
        if absent:
            raise ReportError(f"no registers found in {', '.join(absent)}")

    pool = {}
    for paths in sections.values():
        for path in paths:
            key = (path["start"], path["end"])
            if key not in pool or pool[key]["slack"] > path["slack"]:
                pool[key] = annotate(path, classes)
    ranked = sorted(pool.values(), key=lambda item: item["slack"])

    worst = {}
    if classes:
        for path in ranked:
            for name in classify(path):
                worst.setdefault(name, path)
    if require_checks:
        missing = [name for name, _ in CHECKS if name not in worst]
        if missing:
            raise ReportError(f"no timed path for {', '.join(missing)}")

    out = []
    out.append(f"Synthesis of {top}, ASAP7 slow corner, clock {period} ps")
    out.append("")
    out.append("Summary")
    out.append(f"  cells                  {results['cells']}")
    out.append(f"  registers              {results['registers']}")
    out.append(f"  macros                 {macros}")
    out.append(f"  area                   {results['design_area']:.1f} um2")
    out.append(f"  worst setup slack      {results['wns']:.1f} ps")
    out.append(f"  total negative slack   {results['tns']:.1f} ps")
    out.append(f"  layout estimate slack  {estimate} ps")
    out.append("")
    out.append("The worst and total slack are timed with ideal clocks and wires by fan-out.")
    out.append("The layout estimate adds wires by a rough placement, the clock tree and port buffers.")
    out.append("")

    order = sorted(units, key=lambda name: (name == "top", name))
    out.append("Units")
    out.append(f"  {'unit':12s} {'registers':>10s} {'ending in':>10s} {'starting in':>12s}")
    for unit in order:
        ending = [path["slack"] for path in ranked if path["end_unit"] == unit]
        starting = [path["slack"] for path in ranked if path["start_unit"] == unit]
        out.append(
            f"  {unit:12s} {units[unit]:10d} "
            f"{(f'{min(ending):.1f}' if ending else '-'):>10s} "
            f"{(f'{min(starting):.1f}' if starting else '-'):>12s}"
        )
    out.append("")
    out.append("Slack in ps of the worst path that ends or starts at a register or macro of the unit.")
    out.append("")

    out.append("Worst path by unit where it ends")
    for unit in order + ["port"]:
        candidates = [path for path in ranked if path["end_unit"] == unit]
        if candidates:
            label = "outputs" if unit == "port" else unit
            out.append(f"  {label:12s} {describe(candidates[0])}")
    out.append("")

    if classes:
        out.append("Design-review paths")
        for name, title in CHECKS:
            if name in worst:
                out.append(f"  {name:5s} {title}")
                out.append(f"        {describe(worst[name])}")
            else:
                out.append(f"  {name:5s} {title}: no such path")
        out.append("")

    out.append("Worst paths")
    for path in ranked[:20]:
        out.append(f"  {describe(path)}")
    out.append("")

    out.append("Path detail")
    failing = {}
    for unit in order + ["port"]:
        candidates = [path for path in ranked if path["end_unit"] == unit]
        if candidates and candidates[0]["slack"] < 0:
            failing[unit] = candidates[0]
    shown = [ranked[0]] + [worst[name] for name, _ in CHECKS if name in worst]
    shown += list(failing.values())
    for index, path in enumerate(shown):
        if path in shown[:index]:
            continue
        labels = [name for name, _ in CHECKS if worst.get(name) is path]
        labels += [f"worst into {unit}" for unit, item in failing.items() if item is path]
        if path is ranked[0]:
            labels.insert(0, "worst path")
        out.append(f"  {', '.join(labels)}")
        out.extend(detail(path))
        out.append("")
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--require-checks", action="store_true")
    parser.add_argument("-o", "--output", type=Path, required=True)
    args = parser.parse_args()
    try:
        text = build(args.directory, args.top, args.require_checks)
    except ReportError as error:
        print(f"kz_synth_report: {error}", file=sys.stderr)
        return 1
    args.output.write_text(text)
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
