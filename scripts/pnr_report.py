#!/usr/bin/env python3

import re
import sys
from pathlib import Path

PERIOD = 3125.0
NUMBER = r"-?[0-9]+\.[0-9]"
# Every line of a log of scripts/sta.tcl must match one of these
STA_LINES = {
    "library": r"LIBRARY (\S+)",
    "spef": r"SPEF (\S+)",
    "propagated": r"PROPAGATED (\S+) ([01])",
    "virtual": r"VIRTUAL (\S+)",
    "unannotated": r"UNANNOTATED (\d+)",
    "endpoints": r"ENDPOINTS (\d+)",
    "unconstrained": r"UNCONSTRAINED (\d+)",
    "check_setup": r"CHECK_SETUP (\d+)",
    "slew": r"SLEW (\d+)",
    "capacitance": r"CAPACITANCE (\d+)",
    "fanout": r"FANOUT (\d+|none)",
    "async_pins": r"ASYNC_PINS (\d+)",
    "recovery": rf"ASYNC (WC|BC) recovery ({NUMBER}) ({NUMBER}) (\d+)",
    "removal": rf"ASYNC (WC|BC) removal ({NUMBER}) ({NUMBER}) (\d+)",
    "other": rf"OTHER (WC|BC) (max|min) ({NUMBER}) ({NUMBER})",
    "result": rf"RESULT (WC|BC) (max|min) ({NUMBER}) ({NUMBER})",
}
LISTS = ("library", "propagated", "virtual")
DETAILS = [
    r"(unannotated|unconstrained|setup check): .*",
    # The platform's cell libraries have a timing group on an output pin
    r"Warning 1212: \S+\.lib(\.gz)? line \d+, timing group from output port\.",
]
CHECK = {"WC": "max", "BC": "min"}
TAGS = {"WC": ("SS", "WC"), "BC": ("FF", "BC")}


class Failure(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Failure(f"{path} is missing")
    return path.read_text(errors="replace")


def last(pattern, text, path, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise Failure(f"{path} has no {what}")
    return found[-1]


def slack(value, path):
    # OpenSTA gives a huge slack when nothing is timed
    if abs(float(value)) > 10 * PERIOD:
        raise Failure(f"{path}: slack {value} ps means nothing was timed")
    return float(value)


def sta(work, unit, corner):
    path = work / f"sta_{unit}_{corner}.log"
    lines = {key: [] for key in STA_LINES}
    for line in read(path).splitlines():
        for key, pattern in STA_LINES.items():
            if match := re.fullmatch(pattern, line):
                lines[key].append(match.groups())
                break
        else:
            if not any(re.fullmatch(pattern, line) for pattern in DETAILS):
                raise Failure(f"{path}: cannot parse '{line}'")
    for key, values in lines.items():
        if key in LISTS:
            continue
        if len(values) != 1:
            raise Failure(f"{path} has {len(values)} {key} lines, expected one")
        lines[key] = values[0]
    if not lines["library"] or not lines["propagated"]:
        raise Failure(f"{path} read no library or propagated no clock")

    # Routed netlist with its own parasitics, every real clock propagated
    if not lines["spef"][0].endswith(f"/{unit}/base/6_final.spef"):
        raise Failure(f"{path} read {lines['spef'][0]}, not the routed SPEF of {unit}")
    if any(flag != "1" for _, flag in lines["propagated"]):
        raise Failure(f"{path}: a clock is ideal")
    # A library of the other corner must never be loaded. The register-file
    # libraries have no corner in their name and serve both.
    for (library,) in lines["library"]:
        tags = re.findall(r"_(SS|FF|TT)_", library) + re.findall(r"_(WC|BC)\.lib$", library)
        if any(tag not in TAGS[corner] for tag in tags):
            raise Failure(f"{path}: {corner} timing read {library}")

    other = "min" if CHECK[corner] == "max" else "max"
    if lines["result"][:2] != (corner, CHECK[corner]) or lines["other"][:2] != (corner, other):
        raise Failure(f"{path} times the wrong corner or check")
    if lines["recovery"][0] != corner or lines["removal"][0] != corner:
        raise Failure(f"{path} gives recovery or removal of the wrong corner")
    # A unit whose flops all clear at a clock edge has no pin to time, and
    # then none may be timed. Otherwise some must be, at both checks.
    pins = int(lines["async_pins"][0])
    resets = int(lines["recovery"][3])
    if (resets == 0) != (pins == 0) or resets != int(lines["removal"][3]):
        raise Failure(f"{path}: of {pins} asynchronous pins, {resets} timed for recovery, "
                      f"{lines['removal'][3]} for removal")
    if int(lines["endpoints"][0]) == 0:
        raise Failure(f"{path} found no endpoints")
    figures = {
        CHECK[corner]: (slack(lines["result"][2], path), float(lines["result"][3])),
        other: (slack(lines["other"][2], path), float(lines["other"][3])),
        "recovery": slack(lines["recovery"][1], path) if pins else None,
        "removal": slack(lines["removal"][1], path) if pins else None,
        "fanout": lines["fanout"][0] if lines["fanout"][0] == "none" else int(lines["fanout"][0]),
    }
    for key in ("unannotated", "unconstrained", "check_setup", "slew", "capacitance"):
        figures[key] = int(lines[key][0])
    return figures


def record(path):
    """revision, modified and override lines written by pnr.sh"""
    lines = [line.split(" ", 1) for line in read(path).splitlines() if " " in line]
    found = dict(lines)
    if not re.fullmatch(r"[0-9a-f]{40}", found.get("revision", "")) or \
            found.get("modified") not in ("yes", "no"):
        raise Failure(f"{path} gives no revision or tree state")
    found["override"] = [value for key, value in lines if key == "override"]
    return found


def flow_logs(work, unit):
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"
    result = {}

    # AREA AND CELLS
    path = logs / "6_report.log"
    text = read(path)
    area, utilization = last(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$", text, path,
                             "design area")
    result["area"], result["utilization"] = float(area), float(utilization)
    rows = {}
    table = text.split("Cell type report:")
    if len(table) < 2:
        raise Failure(f"{path} has no cell type report")
    for line in table[-1].split("\n")[1:]:
        match = re.fullmatch(r"  (\S.*?)\s+(\d+)\s+([0-9.]+)", line)
        if not match:
            raise Failure(f"{path}: cannot parse '{line}'")
        rows[match.group(1)] = int(match.group(2))
        if match.group(1) == "Total":
            break
    if not {"Total", "Fill cell", "Tap cell"} <= rows.keys():
        raise Failure(f"{path} has no Total, Fill cell or Tap cell row")
    result["cells"] = rows["Total"] - rows["Fill cell"] - rows["Tap cell"]

    # ROUTING
    path = logs / "5_2_route.log"
    text = read(path)
    if "[INFO DRT-0198] Complete detail routing." not in text:
        raise Failure(f"{path}: detailed routing did not complete")
    final = text.split("[INFO DRT-0195] Start")[-1]
    result["drc"] = int(last(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", final, path,
                             "violation count after its last iteration"))
    result["antenna"] = int(last(r"^\[INFO ANT-0002\] Found (\d+) net violations\.$", text, path,
                                 "antenna check"))
    path = reports / "5_route_drc.rpt"
    listed = len(re.findall(r"^\s*violation type:", read(path), re.MULTILINE))
    if listed != result["drc"]:
        raise Failure(f"{path} lists {listed} violations, the router counted {result['drc']}")

    # RUN TIME AND MEMORY of every step of the flow
    steps = sorted(path for path in logs.glob("[1-6]_*.log") if not path.name.endswith(".tmp.log"))
    if not steps:
        raise Failure(f"{logs} has no step logs")
    seconds, kbytes = 0.0, 0
    for path in steps:
        for hours, minutes, secs, memory in re.findall(
                r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..* Peak memory: (\d+)KB\.$",
                read(path), re.MULTILINE) or [(None,) * 4]:
            if memory is None:
                raise Failure(f"{path} gives no elapsed time and peak memory")
            seconds += 3600 * int(hours or 0) + 60 * int(minutes) + float(secs)
            kbytes = max(kbytes, int(memory))
    result["minutes"], result["memory"] = seconds / 60, kbytes / 2**20
    return result


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py <work folder> <unit>")
    work, unit = Path(sys.argv[1]), sys.argv[2]
    try:
        source = record(work / f"source_{unit}.txt")
        timing = work / f"timing_{unit}.txt"
        timing = record(timing) if timing.exists() else None
        worst, best = sta(work, unit, "WC"), sta(work, unit, "BC")
        flow = flow_logs(work, unit)
    except Failure as failure:
        sys.exit(f"pnr FAILED: {failure}")

    def state(found):
        changes = "uncommitted changes" if found["modified"] == "yes" else "no uncommitted changes"
        return f"{found['revision'][:7]} ({changes})"

    slacks = [("setup WNS / TNS WC (ps)", *worst["max"]), ("hold WNS / TNS BC (ps)", *best["min"]),
              ("setup WNS BC (ps)", best["max"][0]), ("hold WNS WC (ps)", worst["min"][0]),
              ("recovery WC / BC (ps)", worst["recovery"], best["recovery"]),
              ("removal BC / WC (ps)", best["removal"], worst["removal"])]
    counts = [(f"{title} WC / BC", worst[key], best[key]) for title, key in (
        ("slew violations", "slew"), ("cap violations", "capacitance"), ("fanout violations", "fanout"),
        ("unconstrained endpoints", "unconstrained"), ("check_setup warnings", "check_setup"),
        ("wires without parasitics", "unannotated"))]
    counts += [("router DRC violations", flow["drc"]), ("antenna violations", flow["antenna"])]
    # (title, text, failed)
    rows = [(title, " / ".join("none" if value is None else f"{value:.1f}" for value in values),
             any(value is not None and value < 0 for value in values))
            for title, *values in slacks]
    rows += [(title, " / ".join(map(str, values)), any(value not in (0, "none") for value in values))
             for title, *values in counts]
    rows += [("cells (no fill or tap)", str(flow["cells"]), False),
             ("area (um2)", f"{flow['area']:.1f}", False),
             ("utilization (%)", f"{flow['utilization']:.0f}", False),
             ("flow run time (min)", f"{flow['minutes']:.1f}", False),
             ("peak memory (GB)", f"{flow['memory']:.1f}", False)]
    print(f"{unit}, laid out at revision {state(source)}")
    if timing and timing["revision"] != source["revision"]:
        print(f"  timed again at revision {state(timing)}")
    for override in source["override"]:
        print(f"  flow variable changed for this layout: {override}")
    for title, text, bad in rows:
        print(f"  {title:34} {text:>16}{'  FAILED' if bad else ''}")
    failed = [title for title, _, bad in rows if bad]
    if failed:
        sys.exit(f"pnr FAILED: {unit}: {', '.join(failed)}")
    print(f"pnr passed: {unit}")


if __name__ == "__main__":
    main()
