#!/usr/bin/env python3

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "expect"]

# Fixed operator list: (name, pattern, replacement). The first one that
# matches a drawn line, starting at a seeded offset, is applied once.
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("lt_to_le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("gt_to_ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("plus_to_minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus_to_plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[\w(])(?!=)", ""),
    ("bitand_to_or", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bitor_to_and", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
    ("negate_if", r"\bif \((.*)\)( begin)?$", r"if (!(\1))\2"),
    ("swap_shift", r"(?<=[\w)\]]) (<<|>>) (?=[\w(])", lambda match: " >> " if match.group(1) == "<<" else " << "),
]

# Operators of the arith kind, each on a data operand
ARITH_OPERATORS = {"eq_to_ne", "ne_to_eq", "lt_to_le", "gt_to_ge", "ge_to_gt", "plus_to_minus",
                   "minus_to_plus", "swap_shift"}

# Unit file to the test that must catch its faults
UNIT_TESTS = {
    "rtl/gpf_cadence.sv": "dv/tests/unit/test_cadence.py",
    "rtl/gpf_link_rx.sv": "dv/tests/unit/test_link_rx.py",
    "rtl/gpf_regionizer.sv": "dv/tests/unit/test_regionizer.py",
    "rtl/gpf_regs.sv": "dv/tests/unit/test_regs.py",
    "rtl/gpf_counter.sv": "dv/tests/unit/test_regs.py",
    "rtl/gpf_regionizer_locate.sv": "dv/tests/unit/test_regionizer.py",
    "rtl/gpf_store_slots.sv": "dv/tests/unit/test_regionizer.py",
    "rtl/gpf_regionizer_send.sv": "dv/tests/unit/test_regionizer.py",
    "rtl/gpf_region_store.sv": "dv/tests/unit/test_regionizer.py",
    "rtl/gpf_halo_rx.sv": "dv/tests/unit/test_halo_rx.py",
    "rtl/gpf_pf_arbiter.sv": "dv/tests/unit/test_vertex_arbiter.py",
    "rtl/gpf_puppi_vertex.sv": "dv/tests/unit/test_vertex_arbiter.py",
    "rtl/gpf_puppi_weight.sv": "dv/tests/unit/test_puppi.py",
    "rtl/gpf_puppi_cone.sv": "dv/tests/unit/test_puppi.py",
    "rtl/gpf_puppi_recip.sv": "dv/tests/unit/test_puppi.py",
    "rtl/gpf_packer.sv": "dv/tests/unit/test_packer.py",
    "rtl/gpf_sorter.sv": "dv/tests/unit/test_sorter.py",
    "rtl/gpf_framer.sv": "dv/tests/unit/test_framer.py",
    "rtl/gpf_crc_pkg.sv": "dv/tests/unit/test_framer.py",
    "rtl/gpf_frame_buffer.sv": "dv/tests/unit/test_jet_framer.py",
    "rtl/gpf_jet_framer.sv": "dv/tests/unit/test_jet_framer.py",
    "rtl/gpf_jet_pe.sv": "dv/tests/unit/test_jet_chain.py",
    "rtl/gpf_jet_chain.sv": "dv/tests/unit/test_jet_chain.py",
    "rtl/gpf_cone_test.sv": "dv/tests/unit/test_jet_chain.py",
    "rtl/gpf_tau_seed_pe.sv": "dv/tests/unit/test_tau_chain.py",
    "rtl/gpf_tau_seeds.sv": "dv/tests/unit/test_tau_chain.py",
    "rtl/gpf_tau_pe.sv": "dv/tests/unit/test_tau_chain.py",
    "rtl/gpf_tau_chain.sv": "dv/tests/unit/test_tau_chain.py",
    "rtl/gpf_tau_framer.sv": "dv/tests/unit/test_tau_framer.py",
    "rtl/gpf_jet_sums.sv": "dv/tests/unit/test_jet_sums.py",
    "rtl/gpf_jet_cordic.sv": "dv/tests/unit/test_jet_sums.py",
    "rtl/gpf_regs_counters.sv": "dv/tests/unit/test_regs.py",
    "rtl/gpf_regs_spy.sv": "dv/tests/unit/test_regs.py",
    "rtl/gpf_spy.sv": "dv/tests/unit/test_spy.py",
    "rtl/gpf_spy_link.sv": "dv/tests/unit/test_spy.py",
    "rtl/gpf_cand_store.sv": "dv/tests/unit/test_cand_store.py",
    "rtl/gpf_had_linker_pe.sv": "dv/tests/unit/test_had_linker_pe.py",
    "rtl/gpf_had_linker.sv": "dv/tests/unit/test_had_linker.py",
    "rtl/gpf_track_claim.sv": "dv/tests/top/test_top_neutral.py::test_top_neutral[em_tie]",
    "rtl/gpf_em_linker.sv": "dv/tests/top/test_top_neutral.py::test_top_neutral[electron_limits]",
    "rtl/gpf_mu_linker.sv": "dv/tests/top/test_top_neutral.py::test_top_neutral[muon_and_electron]",
    "rtl/gpf_pf_sums.sv": "dv/tests/unit/test_vertex_arbiter.py",
    "rtl/gpf_pf_neutral.sv": "dv/tests/unit/test_vertex_arbiter.py",
    "rtl/gpf_hist.sv": "dv/tests/unit/test_hist.py",
    "rtl/gpf_top.sv": "dv/tests/top/test_top_pup.py::test_top_pup[pup_truncation_ties]",
}

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|first|last|active|count|window|lock|start|swap|close|"
    r"commit|busy|pending|ready|drop|phase|parity|open|miss|early|quiet|candidate|"
    r"settle|flag|clear|err|we|re|bank)\w*",
    re.IGNORECASE,
)

# Parts of names that mark stream position, handshakes, counters and addresses
CONTROL_PARTS = re.compile(
    r"(valid|first|last|active|count|lock|start|swap|close|commit|busy|pending|ready|drop|"
    r"phase|parity|open|miss|early|quiet|settle|flag|clear|err|we|re|bank|state|armed|delay|"
    r"hold|steps|seq|done|load|publish|decide|inflight|avail|backlog|skid|waddr|raddr|word|"
    r"words|slot|live|write|read|stalled)",
    re.IGNORECASE,
)
CONSTANT = re.compile(r"(\d+|\d*'s?[bdh][0-9a-fA-F_xz]+|'[01]|[A-Z]\w*)")


def mutable_lines(path):
    """Lines of logic that at least one operator changes, with their kind."""
    lines = path.read_text().splitlines()
    result = []
    depth = 0
    checks_depth = 0
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        code = stripped.split("//")[0]

        # Code kept out of synthesis is checker code, where a fault tests the
        # checker and not the design
        if checks_depth:
            if code.startswith(("`ifdef", "`ifndef")):
                checks_depth += 1
            elif code.startswith("`endif"):
                checks_depth -= 1
            continue
        if code.startswith("`ifndef SYNTHESIS"):
            checks_depth = 1
            continue

        # Assertion macros and properties are checks, not logic
        if depth or re.search(r"`GPF_(ASSERT|COVER)|\bassert\b|\bproperty\b", code):
            depth += code.count("(") - code.count(")")
            depth = max(depth, 0)
            continue
        if not code or code.startswith("`"):
            continue
        if re.match(r"(localparam|parameter|typedef|import|module|input|output|logic|wire|for|genvar)\b", code):
            continue
        if "rst_ni" in code:
            continue
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            result.append((number, text, kind))
    return result


def data_operand(code, match):
    """False when both operands next to the operator are constants."""
    left = re.search(r"([\w']+)$", code[: match.start()])
    right = re.match(r"([\w']+)(?![\w'(\[.])", code[match.end() :])
    constant_left = left is not None and CONSTANT.fullmatch(left.group(1)) is not None
    constant_right = right is not None and CONSTANT.fullmatch(right.group(1)) is not None
    return not (constant_left and constant_right)


def arith_lines(path):
    """Data lines with value-carrying arithmetic or a compare on data.

    Reset branches, reset-value functions, parameter expressions, checks kept
    out of synthesis, counters and lines that name control state are left out.
    """
    lines = path.read_text().splitlines()
    excluded = set()
    reset_depth = 0
    in_reset_function = False
    in_parameter = False
    in_checks = False
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0].strip()

        if reset_depth:
            excluded.add(number)
            for word in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if word == "begin" else -1
                if not reset_depth:
                    break
        elif re.match(r"if \(!rst_ni\) begin$", code):
            excluded.add(number)
            reset_depth = 1

        if re.match(r"function\b.*reset\w*\s*\(", code):
            in_reset_function = True
        if in_reset_function:
            excluded.add(number)
            in_reset_function = not code.startswith("endfunction")

        if in_parameter:
            excluded.add(number)
            following = lines[number].strip() if number < len(lines) else ""
            in_parameter = not code.endswith((";", ",")) and not following.startswith(")")
        elif re.match(r"(localparam|parameter)\b", code) and not code.endswith((";", ",")):
            in_parameter = True

        if code.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            excluded.add(number)
            in_checks = not code.startswith("`endif")

    result = []
    for number, text, _ in mutable_lines(path):
        code = text.split("//")[0]
        if number in excluded:
            continue
        names = [part for name in re.findall(r"[A-Za-z_]\w*", code) for part in re.split(r"[_.]", name)]
        if any(CONTROL_PARTS.fullmatch(part) for part in names):
            continue
        target = re.match(r"\s*(?:assign\s+|else\s+|if \(.*\)\s*)?([A-Za-z_]\w*)", code)
        if target and re.search(r"[+-] 1'b1", code) and re.search(rf"\b{target.group(1)}\b", code[target.end() :]):
            continue
        if any(name in ARITH_OPERATORS and any(data_operand(code, m) for m in re.finditer(pattern, code))
               for name, pattern, _ in OPERATORS):
            result.append((number, text, "arith"))
    return result


def shuf(items, seed):
    """Order items with coreutils shuf, fed by a seeded byte stream."""
    source = random.Random(seed).randbytes(1 << 16)
    with tempfile.NamedTemporaryFile() as handle:
        handle.write(source)
        handle.flush()
        output = subprocess.run(
            ["shuf", f"--random-source={handle.name}"],
            input="\n".join(str(i) for i in range(len(items))) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout.split()
    return [items[int(i)] for i in output]


def mutate_arith(text, seed):
    """Apply the first arith operator, from a seeded offset, at a data operand."""
    start = random.Random(seed).randrange(len(OPERATORS))
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        if name not in ARITH_OPERATORS:
            continue
        code, _, comment = text.partition("//")
        for match in re.finditer(pattern, code):
            if data_operand(code, match):
                new = match.expand(replacement) if isinstance(replacement, str) else replacement(match)
                new_code = code[: match.start()] + new + code[match.end() :]
                return name, new_code + (("//" + comment) if comment else "")
    return None, None


def mutate(text, seed):
    start = random.Random(seed).randrange(len(OPERATORS))
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        code, _, comment = text.partition("//")
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return name, new_code + (("//" + comment) if comment else "")
    return None, None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n")
        handle.write("# the RTL, never to the product. Drawn by scripts/mutants.py draw, except\n")
        handle.write("# rows whose operator the script does not have, which are written by hand.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def new_row(number, unit, line, kind, operator, old, new):
    return {
        "id": f"M{number:02d}",
        "file": unit,
        "line": line,
        "kind": kind,
        "operator": operator,
        "old": old.strip(),
        "new": new.strip(),
        "test": UNIT_TESTS[unit],
        "expect": "killed",
    }


def added_lines(unit, revision):
    """Line numbers of a file that were added or changed since a revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", unit], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def draw(args):
    rows = read_table()
    # A row's line may have moved since it was drawn, so its text marks it too
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for spec in args.units:
        unit, count, *kind = spec.split(":")
        count = int(count)
        path = ROOT / unit
        # With --since only the lines changed after that revision are drawn
        allowed = added_lines(unit, args.since) if args.since else None
        if kind == ["arith"]:
            candidates = [c for c in arith_lines(path)
                          if (unit, c[0]) not in taken and (unit, c[1].strip()) not in taken_text
                          and (allowed is None or c[0] in allowed)]
            picked = shuf(candidates, f"{args.seed}:{unit}:arith")[:count]
            if len(picked) < count:
                raise SystemExit(f"{spec}: only {len(picked)} arith lines left")
            for number, text, line_kind in picked:
                operator, new = mutate_arith(text, f"{args.seed}:{unit}:{number}")
                rows.append(new_row(next_id, unit, number, line_kind, operator, text, new))
                next_id += 1
            continue
        candidates = [c for c in mutable_lines(path)
                      if (unit, c[0]) not in taken and (unit, c[1].strip()) not in taken_text
                      and (allowed is None or c[0] in allowed)]
        control = shuf([c for c in candidates if c[2] == "control"], f"{args.seed}:{unit}:control")
        data = shuf([c for c in candidates if c[2] == "data"], f"{args.seed}:{unit}:data")
        want_control = {"control": count, "data": 0}.get(kind[0], None) if kind else (count + 1) // 2
        if want_control is None:
            raise SystemExit(f"{spec}: the kind is control, data or arith")
        picked = control[:want_control] + data[: count - want_control]
        if len(picked) < count:
            picked += control[want_control : want_control + count - len(picked)]
        for number, text, kind in picked:
            operator, new = mutate(text, f"{args.seed}:{unit}:{number}")
            rows.append(new_row(next_id, unit, number, kind, operator, text, new))
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


# Units proved at the reduced size of their formal harness
PROOF_PARAMETERS = {
    "gpf_sorter": "-G Slots=4 -G WindowCycles=3",
}


def prove_equivalent(row, work):
    """Prove the mutated unit equal to the original with eqy."""
    module = Path(row["file"]).stem
    parameters = PROOF_PARAMETERS.get(module, "")
    include = ROOT / "rtl" / "include"
    listed = [line.strip() for line in (ROOT / "rtl" / "gpf.f").read_text().splitlines()]
    sources = [name for name in listed if name.endswith(".sv")]
    sides = {"gold": ROOT, "gate": work / "repo"}
    config = []
    for side, root in sides.items():
        files = " ".join(str(root / name) for name in sources)
        config += [f"[{side}]",
                   f"read_slang -D SYNTHESIS -I {include} {parameters} {files} --top {module}",
                   f"prep -top {module}", ""]
    # One partition for the whole unit: the same match points and obligations as
    # a partition per signal bit, but one solver run in place of thousands.
    config += ["[collect *]", "group *", ""]
    config += ["[strategy sby]", "use sby", "depth 5", "engine smtbmc bitwuzla", ""]
    attempts = [config]
    # A fault can change a net whose value the logic after it never uses. The
    # second attempt takes that net out of the match points, so the proof
    # follows it to the flops and outputs it feeds.
    written = re.match(r"\s*(?:assign\s+|else\s+)?(?:if \(.*\)\s*)?([A-Za-z_]\w*)[^=<]*(?:<=|=)(?!=)",
                       row["old"])
    if written:
        name = written.group(1)
        attempts.append(config + ["[match *]", f"gold-nomatch {name}", f"gate-nomatch {name}", ""])
    for attempt in attempts:
        (work / "proof.eqy").write_text("\n".join(attempt))
        proof = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, capture_output=True, text=True,
                               timeout=1800)
        if proof.returncode == 0 and "Successfully proved designs equivalent" in proof.stdout:
            return "equivalent"
    return "not-proved"


def build_environment(work):
    """Share compiled objects between the faults through ccache, where it is installed.

    Each fault builds its own model in its own copy, and most of the generated
    C++ files are the same for every fault of a unit, so the cache sits in the
    main build folder and paths are taken relative to the copy.
    """
    environment = dict(os.environ)

    # Every copy builds in its own folder and without coverage
    environment.pop("GPF_BUILD_DIR", None)
    environment.pop("GPF_COVERAGE", None)

    if shutil.which("ccache"):
        environment.update({
            "OBJCACHE": "ccache",
            "CCACHE_DIR": str(ROOT / "build" / "mutants" / "ccache"),
            "CCACHE_BASEDIR": str(work),
            "CCACHE_NOHASHDIR": "1",
            "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
        })
    return environment


def run_one(row, keep):
    work = Path(tempfile.mkdtemp(prefix=f"gpf_{row['id']}_"))
    try:
        shutil.copytree(ROOT, work / "repo", ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
        target = work / "repo" / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            # The line may have moved with edits above it
            matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
            if len(matches) != 1:
                return row["id"], "line-gone", ""
            index = matches[0]
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        if row["expect"] == "equivalent":
            return row["id"], prove_equivalent(row, work), ""
        # The faulted unit alone is enough to find a fault that does not build
        lint = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-f", "rtl/gpf.f",
             "--top-module", Path(row["file"]).stem],
            cwd=work / "repo", capture_output=True, text=True)
        if lint.returncode != 0:
            return row["id"], "no-build", lint.stderr[-400:]
        test = subprocess.run(
            [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", row["test"]],
            cwd=work / "repo", capture_output=True, text=True, timeout=1800, env=build_environment(work))
        tail = test.stdout[-600:]
        if test.returncode == 0:
            return row["id"], "survived", tail
        if "Error" in tail and "build" in tail.lower() and "FAILED" not in tail:
            return row["id"], "no-build", tail
        return row["id"], "killed", tail
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", ""
    finally:
        if not keep:
            shutil.rmtree(work, ignore_errors=True)


def run(args):
    rows = [r for r in read_table() if not args.ids or r["id"] in args.ids]
    if not rows:
        print("no mutants in the table")
        return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, args.keep), rows))
    expected = {r["id"]: r["expect"] for r in rows}
    unexpected = 0
    for ident, outcome, tail in results:
        want = expected[ident]
        # A known row is listed as a known issue: its fault is neither killed nor
        # proved, and it stays out of the failure count until it is resolved.
        ok = (outcome == "killed" or (want == "equivalent" and outcome == "equivalent")
              or (want.startswith("waived") and outcome == "survived")
              or (want.startswith("known") and outcome in ("survived", "not-proved")))
        mark = "ok " if ok else "BAD"
        print(f"{mark} {ident} {outcome} (expect {want})")
        if not ok:
            unexpected += 1
            if args.verbose and tail:
                print("    " + tail.replace("\n", "\n    "))
    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    proved = sum(1 for _, outcome, _ in results if outcome == "equivalent")
    known = sum(1 for ident, outcome, _ in results
                if expected[ident].startswith("known") and outcome in ("survived", "not-proved"))
    rest = len(results) - killed - proved
    print(f"mutants: {killed} killed, {proved} proved equivalent, {rest} neither ({known} known issues), "
          f"{unexpected} unexpected")
    return 1 if unexpected else 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL faults.")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--since", help="draw only from lines changed since this revision")
    draw_parser.add_argument("units", nargs="+", help="file:count[:kind], kind control, data or arith, e.g. rtl/gpf_packer.sv:1:data")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)))
    run_parser.add_argument("--keep", action="store_true")
    run_parser.add_argument("--verbose", action="store_true")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
