#!/usr/bin/env python3
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COVERAGE = Path(os.environ.get("GPF_BUILD_DIR", ROOT / "build")).resolve() / "coverage"
UNIT_TARGET = 90.0
INSTANCE_TARGET = 95.0

# Units as the README's cell table groups them
UNITS = {
    "gpf_top": ["gpf_top", "gpf_pkg", "gpf_puppi_tables_pkg"],
    "gpf_puppi_cone": ["gpf_puppi_cone"],
    "gpf_pf_arbiter": ["gpf_pf_arbiter", "gpf_pf_sums", "gpf_pf_neutral"],
    "gpf_had_linker": ["gpf_had_linker", "gpf_had_linker_pe"],
    "gpf_em_linker": ["gpf_em_linker", "gpf_track_claim"],
    "gpf_mu_linker": ["gpf_mu_linker"],
    "gpf_sorter": ["gpf_sorter"],
    "gpf_regionizer": ["gpf_regionizer", "gpf_regionizer_locate", "gpf_regionizer_send",
                       "gpf_reset_sync"],
    "gpf_region_store": ["gpf_region_store", "gpf_store_slots"],
    "gpf_halo_rx": ["gpf_halo_rx"],
    "gpf_puppi_weight": ["gpf_puppi_weight", "gpf_puppi_recip"],
    "gpf_regs": ["gpf_regs", "gpf_regs_counters", "gpf_regs_spy", "gpf_counter"],
    "gpf_framer": ["gpf_framer", "gpf_frame_buffer", "gpf_crc_pkg"],
    "gpf_jet_chain": ["gpf_jet_chain", "gpf_jet_pe", "gpf_cone_test"],
    "gpf_jet_sums": ["gpf_jet_sums", "gpf_jet_cordic", "gpf_jet_trig_pkg"],
    "gpf_jet_framer": ["gpf_jet_framer"],
    "gpf_tau_seeds": ["gpf_tau_seeds", "gpf_tau_seed_pe"],
    "gpf_tau_chain": ["gpf_tau_chain", "gpf_tau_pe"],
    "gpf_tau_framer": ["gpf_tau_framer"],
    "gpf_packer": ["gpf_packer"],
    "gpf_hist": ["gpf_hist"],
    "gpf_spy": ["gpf_spy"],
    "gpf_spy_link": ["gpf_spy_link"],
    "gpf_link_rx": ["gpf_link_rx"],
    "gpf_puppi_vertex": ["gpf_puppi_vertex"],
    "gpf_cadence": ["gpf_cadence"],
    "gpf_cand_store": ["gpf_cand_store"],
    "gpf_ram_1r1w": ["gpf_ram_1r1w"],
}

CHECK_MACRO = re.compile(r"`GPF_(ASSERT\w*|COVER|CHECK_RESET)\b")
CHECK_STATEMENT = re.compile(r"\b(assert|assume|cover|restrict)\b\s*(property\b|\()")
CHECK_REGION = re.compile(r"`(ifndef\s+SYNTHESIS|ifdef\s+FORMAL)\b")


class DataError(Exception):
    pass


def code_of(text):
    return re.sub(r'"(\\.|[^"\\])*"', '""', text).split("//")[0]


def check_lines(path):
    """Line numbers of assertion and checker code, which coverage leaves out."""
    excluded = set()
    region = []  # per open `ifdef, whether it is a check region
    statement = None  # paren depth and end of an open check statement
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = code_of(text)
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b", code)
        if directive:
            word = directive.group(1)
            if word in ("ifdef", "ifndef"):
                region.append(bool(CHECK_REGION.match(code.strip())))
            elif word == "endif":
                region.pop()
            elif region:
                region[-1] = False
            excluded.add(number)
            continue
        if any(region):
            excluded.add(number)
            continue

        # A macro call ends where its parentheses close, a statement at its semicolon
        if statement is None:
            macro = CHECK_MACRO.search(code)
            if macro:
                statement = ("macro", 0)
                code = code[macro.start():]
            elif CHECK_STATEMENT.search(code):
                statement = ("statement", 0)
        if statement is not None:
            kind, depth = statement
            excluded.add(number)
            depth += code.count("(") - code.count(")")
            done = depth <= 0 if kind == "macro" else depth <= 0 and ";" in code
            statement = None if done else (kind, depth)
    return excluded


def elaboration_lines(path):
    """Line numbers of functions that only parameters and other such functions call."""
    lines = [code_of(text) for text in path.read_text().splitlines()]
    bodies = {}
    for index, code in enumerate(lines):
        match = re.search(r"\bfunction\b.*?(\w+)\s*\(", code)
        if match:
            end = next(i for i in range(index, len(lines)) if re.search(r"\bendfunction\b", lines[i]))
            bodies[match.group(1)] = range(index, end + 1)
    constant = set()
    while True:
        found = set()
        for name, body in bodies.items():
            calls = [i for i, code in enumerate(lines) if re.search(rf"\b{name}\s*\(", code) and i not in body]
            if calls and all(re.match(r"\s*(localparam|parameter)\b", lines[i])
                             or any(i in bodies[other] for other in constant) for i in calls):
                found.add(name)
        if found <= constant:
            break
        constant |= found
    return {i + 1 for name in constant for i in bodies[name]}


def parse(path):
    """Points of a Verilator coverage file as dicts of its keys, each with its count."""
    points = []
    lines = path.read_text().splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        raise DataError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)", line)
        if not match:
            raise DataError(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        missing = {"f", "l", "n", "t", "page", "o"} - fields.keys()
        if missing or not fields["l"].isdigit():
            raise DataError(f"{path}:{number}: point without {', '.join(sorted(missing)) or 'line'}")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


# The merged file is for verilator_coverage --annotate, the figures come from the run files
def merge(files):
    merged = COVERAGE / "merged.dat"
    run = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                         capture_output=True, text=True)
    if run.returncode != 0:
        raise DataError(f"verilator_coverage --write failed: {run.stderr.strip() or run.stdout.strip()}")
    return merged


def source(name):
    path = Path(name)
    return (path if path.is_absolute() else ROOT / path).resolve()


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):6.2f}% ({hit}/{total})" if total else "     -"


def main():
    report, failures = [], []
    files = sorted((COVERAGE / "dat").glob("*.dat"))
    if not files:
        raise DataError(f"no coverage data in {COVERAGE / 'dat'}, run make coverage")
    empty = [f.name for f in files if f.stat().st_size == 0]
    if empty:
        raise DataError(f"empty coverage file(s), a simulation ended early: {', '.join(empty)}")
    merge(files)
    points = [point for path in files for point in parse(path)]

    # Same point in every build and instance counts once
    rtl = ROOT / "rtl"
    counts, covers, spans = defaultdict(int), defaultdict(int), {}
    for point in points:
        path = source(point["f"])
        if point["t"] == "user":
            covers[(path, int(point["l"]), point["o"])] += point["count"]
        elif point["t"] in ("line", "branch"):
            if path.parent == rtl:
                key = (path, int(point["l"]), int(point["n"]), point["t"], point["o"])
                counts[key] += point["count"]
                spans[key] = point.get("S", point["l"])
        else:
            raise DataError(f"unexpected coverage type '{point['t']}' at {point['f']}:{point['l']}")

    # Assertion and checker code, and functions run at elaboration only
    excluded_lines = {path: check_lines(path) | elaboration_lines(path) for path in rtl.glob("*.sv")}
    excluded = defaultdict(int)
    for key in list(counts):
        if key[1] in excluded_lines.get(key[0], ()):
            excluded[key[0]] += 1
            del counts[key]

    # Every module of the design has data
    listed = [source(line.strip()) for line in (rtl / "gpf.f").read_text().splitlines()
              if line.strip().endswith(".sv")]
    seen = {key[0] for key in counts}
    for path in listed:
        if re.search(r"^\s*module\b", path.read_text(), re.MULTILINE) and path not in seen:
            failures.append(f"no coverage data for {path.relative_to(ROOT)}")
    grouped = {name for names in UNITS.values() for name in names}
    for path in seen:
        if path.stem not in grouped:
            failures.append(f"{path.relative_to(ROOT)} belongs to no unit in scripts/coverage.py")

    # PER UNIT
    tally = defaultdict(lambda: [0, 0, 0, 0])  # line hit, line total, branch hit, branch total
    for (path, _, _, kind, _), count in counts.items():
        offset = 0 if kind == "line" else 2
        tally[path.stem][offset] += count > 0
        tally[path.stem][offset + 1] += 1
    report.append(f"{'Unit / file':34} {'Line':>22} {'Branch':>22} {'Excluded':>9}")
    for unit, names in UNITS.items():
        report.append(unit)
        for name in names:
            path = rtl / f"{name}.sv"
            line_hit, line_total, branch_hit, branch_total = tally[name]
            report.append(f"  {name + '.sv':32} {figure(line_hit, line_total):>22} "
                          f"{figure(branch_hit, branch_total):>22} {excluded[path]:>9}")
            for kind, hit, total in (("line", line_hit, line_total), ("branch", branch_hit, branch_total)):
                if percent(hit, total) < UNIT_TARGET:
                    failures.append(f"{name}.sv {kind} coverage {percent(hit, total):.2f}% < {UNIT_TARGET}%")

    # INSTANCE
    totals = [sum(t[i] for t in tally.values()) for i in range(4)]
    report.append(f"{'instance':34} {figure(totals[0], totals[1]):>22} "
                  f"{figure(totals[2], totals[3]):>22} {sum(excluded.values()):>9}")
    for kind, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        if percent(hit, total) < INSTANCE_TARGET:
            failures.append(f"instance {kind} coverage {percent(hit, total):.2f}% < {INSTANCE_TARGET}%")

    # UNCOVERED POINTS
    missed = sorted(key for key, count in counts.items() if count == 0)
    report.append("")
    report.append(f"Uncovered points: {len(missed)}")
    for key in missed:
        path, line, column, kind, comment = key
        text = path.read_text().splitlines()[line - 1].strip()
        report.append(f"  {path.relative_to(ROOT)}:{line}:{column} {kind} {comment} "
                      f"(lines {spans[key]}): {text}")

    # COVER POINTS
    report.append("")
    report.append(f"Cover points: {sum(1 for c in covers.values() if c)} of {len(covers)} hit")
    if not covers:
        failures.append("no cover point in the data")
    for (path, line, name), count in sorted(covers.items()):
        where = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path
        report.append(f"  {count:>9} {name} ({where}:{line})")
        if count == 0:
            failures.append(f"cover point {name} at {where}:{line} never hit")

    report.append("")
    report += [f"FAIL {failure}" for failure in failures] or ["PASS every unit, the instance and every cover point"]
    return report, failures


if __name__ == "__main__":
    COVERAGE.mkdir(parents=True, exist_ok=True)
    try:
        lines, failures = main()
    except (DataError, OSError) as error:
        lines, failures = [f"FAIL {error}"], [str(error)]
    text = "\n".join(lines) + "\n"
    (COVERAGE / "report.txt").write_text(text)
    print(text, end="")
    sys.exit(1 if failures else 0)
