#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_tables.py : polar tables and constructor output against py3gpp
# ----------------------------------------------------------------------------
"""Check the polar tables package, and optionally constructor output, against py3gpp.

The package is parsed from its text, so a hand edit or a stale generator
output is caught. With --observed, the file written by the constructor
testbench (+observed=FILE) is checked as well: crc_init of every case against
nrCRCEncode, and for repetition cases the frozen set against
generate_5g_ranking and the pattern against polar_precode_interleave.

Usage: check_tables.py [--package FILE] [--observed FILE]
Exit status 0 when every check passes, 1 otherwise.
"""

import argparse
import pathlib
import re
import sys

import numpy as np
from py3gpp import nrCRCEncode
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

ROOT = pathlib.Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "hfs_polar_tables_pkg.sv"

N_MAX = 512
K_IL_MAX = 164
CRC_LENGTH = 24
SIZES = [32, 64, 128, 256, 512]
REPETITION = 0

# ----------------------------------------------------------------------------
# Package text
# ----------------------------------------------------------------------------

TABLE_RE = re.compile(
    r"localparam\s+logic\s+\[(\d+):0\]\[(\d+):0\]\s+(\w+)\s*=\s*\{(.*?)\};", re.S)
ITEM_RE = re.compile(r"(\d+)'([dh])([0-9a-fA-F]+)")


def read_tables(path):
    """Tables by name, entry 0 first, with each literal's width checked."""
    text = re.sub(r"//[^\n]*", "", path.read_text())
    tables = {}
    for match in TABLE_RE.finditer(text):
        top, msb, name, body = match.groups()
        values = []
        for width, base, digits in ITEM_RE.findall(body):
            if int(width) != int(msb) + 1:
                raise ValueError(f"{name}: literal width {width}, element {int(msb) + 1}")
            values.append(int(digits, 10 if base == "d" else 16))
        if len(values) != int(top) + 1:
            raise ValueError(f"{name}: {len(values)} entries, declared {int(top) + 1}")
        tables[name] = values[::-1]
    return tables


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def expect(self, condition, text):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {text}")


def crc_bits(block):
    """The 24 parity bits nrCRCEncode appends, p_0 first."""
    coded = nrCRCEncode(np.array(block, dtype=int), "24C")
    return [int(v) for v in coded[len(block):, 0]]


def as_parity(value):
    """A 24-bit vector, bit p = coefficient of x^p, as p_0 .. p_23."""
    return [(value >> (CRC_LENGTH - 1 - j)) & 1 for j in range(CRC_LENGTH)]


def check_package(check, tables):
    for name in ("RELIABILITY", "RANK", "PI_MAX", "CRC_ROW", "SUBBLOCK_PERM"):
        check.expect(name in tables, f"table {name} missing")
    if check.failed:
        return

    order = tables["RELIABILITY"]
    frozen_all, _ = generate_5g_ranking(0, N_MAX, sort=False)
    check.expect(order == [int(p) for p in frozen_all],
                 "RELIABILITY differs from generate_5g_ranking(0, 512)")
    check.expect(all(tables["RANK"][p] == r for r, p in enumerate(order)),
                 "RANK is not the inverse of RELIABILITY")

    # Information sets by threshold on the package order, every size and K
    for size in SIZES:
        restricted = [p for p in order if p < size]
        for k in range(1, min(size, K_IL_MAX) + 1):
            _, info = generate_5g_ranking(k, size)
            check.expect(sorted(restricted[-k:]) == [int(p) for p in info],
                         f"information set N={size} K={k}")

    pattern = tables["PI_MAX"]
    for k in range(1, K_IL_MAX + 1):
        derived = [v - (K_IL_MAX - k) for v in pattern if v >= K_IL_MAX - k]
        check.expect(derived == [int(v) for v in polar_precode_interleave(k)],
                     f"interleaver pattern K={k}")

    perm = tables["SUBBLOCK_PERM"]
    for size in SIZES:
        block = size // 32
        derived = [perm[m // block] * block + m % block for m in range(size)]
        check.expect(derived == [int(v) for v in subblock_interleaving(np.arange(size))],
                     f"sub-block interleaver N={size}")

    # A single one followed by x zeros has remainder x^(24+x) mod g.
    for index, row in enumerate(tables["CRC_ROW"]):
        check.expect(as_parity(row) == crc_bits([1] + [0] * index), f"CRC_ROW[{index}]")


def check_observed(check, path):
    cases = 0
    repetition = 0
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "case":
            continue
        a, e, pbch = (int(v) for v in fields[1:4])
        item = dict(zip(fields[4::2], fields[5::2]))
        size = 1 << int(item["n"])
        k = a + CRC_LENGTH
        label = f"a={a} e={e} pbch={pbch}"
        cases += 1

        expected = [0] * CRC_LENGTH if pbch else crc_bits([1] * CRC_LENGTH + [0] * a)
        check.expect(as_parity(int(item["crc"], 16)) == expected, f"{label}: crc_init")

        if int(item["mode"]) != REPETITION:
            continue
        repetition += 1
        frozen = [int(c) for c in item["frozen"]]
        _, info = generate_5g_ranking(k, size)
        check.expect(len(frozen) == size, f"{label}: frozen mask length")
        check.expect([p for p in range(len(frozen)) if not frozen[p]] == [int(p) for p in info],
                     f"{label}: frozen set differs from generate_5g_ranking")
        pattern = [int(v) for v in item["pi"].split(",")]
        check.expect(pattern == [int(v) for v in polar_precode_interleave(k)],
                     f"{label}: pattern differs from polar_precode_interleave")
    check.expect(cases > 0, f"{path}: no cases")
    check.expect(repetition > 0, f"{path}: no repetition cases")
    print(f"observed: {cases} cases, {repetition} with repetition")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--package", type=pathlib.Path, default=PACKAGE)
    parser.add_argument("--observed", type=pathlib.Path)
    args = parser.parse_args()

    check = Checker()
    try:
        check_package(check, read_tables(args.package))
        if args.observed is not None:
            check_observed(check, args.observed)
    except (OSError, ValueError, KeyError) as error:
        check.expect(False, str(error))

    print(f"{check.passed} passed, {check.failed} failed")
    return 0 if check.failed == 0 and check.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
