#!/usr/bin/env python3

import re
import sys
from pathlib import Path

FIELDS = [
    ("setup WNS WC (ps)", "setup_wns"),
    ("setup TNS WC (ps)", "setup_tns"),
    ("hold WNS BC (ps)", "hold_wns"),
    ("hold TNS BC (ps)", "hold_tns"),
    ("cells", "cells"),
    ("area (um2)", "area"),
    ("utilization (%)", "utilization"),
    ("DRC", "drc"),
    ("run time (min)", "minutes"),
    ("peak memory (GB)", "memory"),
]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def last_match(pattern, text, path, what):
    matches = re.findall(pattern, text, re.MULTILINE)
    if not matches:
        raise ReportError(f"{path} has no {what}")
    return matches[-1]


def sta_result(work, block, corner, check):
    path = work / f"sta_{block}_{corner}.log"
    text = read(path)
    lines = [line for line in text.splitlines() if line.startswith("RESULT ")]
    if len(lines) != 1:
        raise ReportError(f"{path} has {len(lines)} RESULT lines, expected one")
    match = re.fullmatch(rf"RESULT {corner} {check} (-?[0-9.]+) (-?[0-9.]+)", lines[0])
    if not match:
        raise ReportError(f"{path}: cannot parse '{lines[0]}'")

    # Every wire of the routed netlist must carry extracted parasitics
    missing = re.findall(r"^UNANNOTATED (\d+)$", text, re.MULTILINE)
    if len(missing) != 1:
        raise ReportError(f"{path} has no count of unannotated wires")
    if int(missing[0]) != 0:
        raise ReportError(f"{path}: {missing[0]} driven wires have no extracted parasitics")
    return float(match.group(1)), float(match.group(2))


def step_times(logs):
    # Every step log of the flow ends with the elapsed time and peak memory of its tool
    steps = sorted(logs.glob("[1-6]_*.log"))
    if not steps:
        raise ReportError(f"{logs} has no step logs")
    seconds, kbytes = 0.0, 0
    for path in steps:
        text = read(path)
        lines = re.findall(r"^Elapsed time: .*$", text, re.MULTILINE)
        if not lines:
            raise ReportError(f"{path} has no elapsed time")
        for line in lines:
            match = re.fullmatch(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\. .* "
                                 r"Peak memory: (\d+)KB\.", line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line}'")
            step = 0.0
            for part in match.group(1).split(":"):
                step = step * 60 + float(part)
            seconds += step
            kbytes = max(kbytes, int(match.group(2)))
    return seconds / 60, kbytes / 2**20


def figures(work, block):
    logs = work / "logs" / "asap7" / block / "base"
    result = {}
    result["setup_wns"], result["setup_tns"] = sta_result(work, block, "WC", "max")
    result["hold_wns"], result["hold_tns"] = sta_result(work, block, "BC", "min")

    path = logs / "6_report.log"
    text = read(path)
    area, utilization = last_match(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$",
                                   text, path, "design area")
    result["area"] = float(area)
    result["utilization"] = float(utilization)
    usage = text.split("Cell type report:")
    if len(usage) < 2:
        raise ReportError(f"{path} has no cell type report")
    counts = dict(re.findall(r"^  (\S.*?)\s+(\d+)\s+[0-9.]+$", usage[-1].split("\n\n")[0],
                             re.MULTILINE))
    if "Total" not in counts:
        raise ReportError(f"{path} has no cell total")

    # Fill and tap cells are physical only
    result["cells"] = int(counts["Total"]) - sum(int(counts.get(kind, 0))
                                                 for kind in ("Fill cell", "Tap cell"))

    path = logs / "5_2_route.log"
    text = read(path)
    result["drc"] = int(last_match(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$",
                                   text, path, "violation count"))

    result["minutes"], result["memory"] = step_times(logs)
    return result


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py <work folder> <block> [block ...]")
    work = Path(sys.argv[1])
    rows = []
    try:
        for block in sys.argv[2:]:
            rows.append((block, figures(work, block)))
    except ReportError as error:
        sys.exit(f"pnr FAILED: {error}")

    print(f"{'block':24}" + "".join(f"{title:>20}" for title, _ in FIELDS))
    for block, result in rows:
        cells = []
        for _, key in FIELDS:
            value = result[key]
            cells.append(f"{value:>20.1f}" if isinstance(value, float) else f"{value:>20}")
        print(f"{block:24}" + "".join(cells))

    failed = [block for block, result in rows
              if result["setup_wns"] < 0 or result["hold_wns"] < 0 or result["drc"] != 0]
    if failed:
        sys.exit(f"pnr FAILED: negative slack or router DRC in {' '.join(failed)}")


if __name__ == "__main__":
    main()
