#!/usr/bin/env python3
"""One line per formal proof from the status of its SymbiYosys job."""

import re
import sys
from pathlib import Path

HEADER = re.compile(r"#\s*(prove|bmc depth (\d+))\b")
TIMEOUT_CODES = {124, 137}


def stated_mode(sby):
    """Mode and depth from the first line, checked against the options."""
    lines = sby.read_text().splitlines()
    match = HEADER.match(lines[0]) if lines else None
    if not match:
        return None, "first line states no mode"

    options = {}
    section = None
    for line in lines:
        text = line.split("#", 1)[0].strip()
        if text.startswith("["):
            section = text
        elif section == "[options]" and text:
            key, _, value = text.partition(" ")
            options[key] = value.strip()

    if match.group(1) == "prove":
        if options.get("mode") != "prove":
            return None, "first line says prove, options say mode %s" % options.get("mode")
        if "depth" in options:
            return "prove k %s" % options["depth"], None
        return "prove", None
    depth = match.group(2)
    if options.get("mode") != "bmc" or options.get("depth") != depth:
        return None, "first line says bmc depth %s, options say mode %s depth %s" % (
            depth, options.get("mode"), options.get("depth"))
    return "bmc %s" % depth, None


def job_result(job):
    """Verdict and seconds of one job folder."""
    seconds = "-"
    if (job / "seconds").is_file():
        seconds = (job / "seconds").read_text().strip()
    if (job / "exit_code").is_file():
        code = (job / "exit_code").read_text().strip()
        if code.isdigit() and int(code) in TIMEOUT_CODES:
            return "TIMEOUT", seconds, "wall-clock limit reached"
    status = job / "run" / "status"
    if not status.is_file():
        return "ERROR", seconds, "no status, see %s" % (job / "sby.log")
    words = status.read_text().split()
    if not words or words[0] not in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR"):
        return "ERROR", seconds, "unreadable status"
    verdict = words[0]
    if verdict == "PASS":
        return verdict, seconds, ""
    return verdict, seconds, "see %s" % (job / "run" / "logfile.txt")


def main():
    if len(sys.argv) < 2:
        print("usage: summary.py BUILD_FORMAL_DIR SBY_FILE...")
        return 2
    build = Path(sys.argv[1])
    files = [Path(name) for name in sys.argv[2:]]
    if not files:
        print("no proof found")
        return 1

    rows = []
    for sby in files:
        unit = sby.parent.name
        proof = sby.stem
        mode, problem = stated_mode(sby)
        verdict, seconds, note = job_result(build / unit / proof)
        if problem:
            verdict, note = "ERROR", problem
        rows.append((unit, proof, mode or "-", verdict, seconds, note))

    widths = [max(len(row[i]) for row in rows) for i in range(4)]
    failed = 0
    for row in rows:
        cells = [row[i].ljust(widths[i]) for i in range(4)]
        print("  ".join(cells + [row[4].rjust(4) + " s"] + ([row[5]] if row[5] else [])))
        failed += row[3] != "PASS"
    print("%d proofs, %d passed, %d not passed" % (len(rows), len(rows) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
