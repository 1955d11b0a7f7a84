#!/usr/bin/env python3
"""Write rtl/gpf_puppi_tables_pkg.sv, the RECIP, LN and PROB tables of the PUPPI weights."""

import math
from fractions import Fraction

import gen_gpf_table

PACKAGE = "gpf_puppi_tables_pkg"
SIZE = 512
BANK = 256

# Distance from a rounding boundary below which a float result is not trusted
MARGIN = 1e-6


def round_half_up(value: Fraction) -> int:
    return math.floor(value + Fraction(1, 2))


def round_float(value: float) -> int:
    fraction = value + 0.5 - math.floor(value + 0.5)
    if min(fraction, 1.0 - fraction) < MARGIN:
        raise ValueError(f"{value!r} is too close to a rounding boundary")
    return math.floor(value + 0.5)


def recip_table():
    return [round_half_up(Fraction(2**20, 1025 + 2 * m)) for m in range(SIZE)]


def ln_table():
    return [round_float(65536 * math.log((1025 + 2 * q) / 1024)) for q in range(SIZE)]


def prob_table():
    return [round_float(256 * math.erf(i / (128 * math.sqrt(2)))) for i in range(SIZE)]


def table_lines(name, label, width_name, width, values):
    return gen_gpf_table.banked_table_lines(name, label, "BankSize", width_name, "TableIndexW",
                                            width, values)


def package_text():
    declarations = [
        "  // Each table is held in two banks of 256 entries, so no constant array",
        "  // read by address exceeds 4,096 bits. Banks list their last entry first.",
        f"  localparam int unsigned BankSize = {BANK};",
    ]
    tables = table_lines("recip", "RECIP[m] = round(2^20 / (1025 + 2m))", "RecipW", 10,
                         recip_table())
    tables.append("")
    tables += table_lines("ln", "LN[q] = round(65536 * ln((1025 + 2q) / 1024))", "LnW", 16,
                          ln_table())
    tables.append("")
    tables += table_lines("prob", "PROB[i] = round(256 * erf(i / (128 * sqrt(2))))", "WeightW", 9,
                          prob_table())
    return gen_gpf_table.package_text(__file__, PACKAGE, declarations, tables)


if __name__ == "__main__":
    gen_gpf_table.main(__file__, __doc__, PACKAGE, package_text)
