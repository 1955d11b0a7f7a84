#!/usr/bin/env python3
"""Write rtl/gpf_jet_trig_pkg.sv, the quarter-wave table and the CORDIC angles of the jet sums."""

import math

import gen_gpf_table

PACKAGE = "gpf_jet_trig_pkg"
QUARTER = 360
SCALE = 16384
WIDTH = 15
INDEX_WIDTH = 9
BANK = 256

ITERATIONS = 12
ANGLE_SCALE = 720 * 64
ANGLE_WIDTH = 18

# Distance from a rounding boundary below which a float result is not trusted
MARGIN = 1e-6


def round_half_away(value: float) -> int:
    magnitude = abs(value)
    fraction = magnitude - math.floor(magnitude)
    if abs(fraction - 0.5) < MARGIN:
        raise ValueError(f"{value!r} is too close to a rounding boundary")
    rounded = math.floor(magnitude + 0.5)
    return rounded if value >= 0 else -rounded


def quarter_table():
    # cos(pi/2) is not exactly zero in floats, so the rounding takes care of it
    return [round_half_away(SCALE * math.cos(n * math.pi / 720)) for n in range(QUARTER + 1)]


def angle_table():
    return [round_half_away(math.atan(2.0**-i) * ANGLE_SCALE / math.pi) for i in range(ITERATIONS)]


def package_text():
    quarter = quarter_table()
    angles = angle_table()
    if quarter[0] != SCALE or quarter[QUARTER] != 0 or min(quarter) < 0:
        raise ValueError("quarter-wave table does not run from 16384 down to 0")
    if max(angles) >= 2 ** (ANGLE_WIDTH - 1):
        raise ValueError("CORDIC angles need more than 18 bits")

    padded = quarter + [0] * (2 * BANK - len(quarter))
    declarations = [
        "  // The quarter-wave table is held in two banks of 256 entries, so no constant",
        "  // array read by address exceeds 4,096 bits. Banks list their last entry",
        f"  // first. Entries past {QUARTER} are zero and are never read for a valid jet.",
        f"  localparam int unsigned QuarterW = {WIDTH};",
        f"  localparam int unsigned QuarterIndexW = {INDEX_WIDTH};",
        f"  localparam int unsigned QuarterBankSize = {BANK};",
    ]
    tables = gen_gpf_table.banked_table_lines(
        "quarter", "Q[n] = round(16384 * cos(n * pi / 720)), half away from zero",
        "QuarterBankSize", "QuarterW", "QuarterIndexW", WIDTH, padded)
    tables += [
        "",
        "  // A[i] = round(atan(2^-i) * 720 * 64 / pi), angle unit pi/720/64",
        *gen_gpf_table.array_lines("CordicAngle", "CordicIterations", "CordicAngleW", ANGLE_WIDTH,
                                   angles),
    ]
    return gen_gpf_table.package_text(__file__, PACKAGE, declarations, tables)


if __name__ == "__main__":
    gen_gpf_table.main(__file__, __doc__, PACKAGE, package_text)
