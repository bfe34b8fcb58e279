#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_cases.py : re-derive job-file truth with py3gpp decoders
# ----------------------------------------------------------------------------
"""Check the committed job files and the code construction behind them.

Usage: python3 dv/scripts/check_cases.py [--no-sweep] [job ...]
Without job arguments every dv/tests/cases/*.job is checked. Exits non-zero
when any check fails.
"""

import argparse
import pathlib
import sys
import traceback

import numpy as np
from py3gpp import nrBCHDecode, nrPolarDecode, nrRateRecoverPolar

import gen_cases
import hfs_nr

CASES_FOLDER = gen_cases.OUTPUT_FOLDER
TRUTH_KINDS = ("found", "absent", "any")


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def record(self, ok, text):
        print(("PASS " if ok else "FAIL ") + text, flush=True)
        if ok:
            self.passed += 1
        else:
            self.failed += 1

    def guarded(self, text, check):
        """Run check() -> (ok, detail); an exception is a failure."""
        try:
            ok, detail = check()
        except Exception as error:  # a crash counts as a failure
            traceback.print_exc()
            ok, detail = False, f"raised {type(error).__name__}: {error}"
        self.record(ok, f"{text}: {detail}" if detail else text)


# ----------------------------------------------------------------------------
# Decoding
# ----------------------------------------------------------------------------

def decode_candidate(soft_bits, A):
    """Decoded K-bit block and the decoder used.

    Repetition at N = 512 runs py3gpp end to end. Other cases need the own
    frozen set, so they run py3gpp's SC decoder on it.
    """
    K = A + hfs_nr.CRC_LENGTH
    E = len(soft_bits)
    N = 2 ** hfs_nr.mother_code_log2(K, E)
    if E >= N == 2 ** hfs_nr.N_MAX_LOG:
        channel = nrRateRecoverPolar(soft_bits.astype(float), K, N, False,
                                     discardRepetition=False)
        block = nrPolarDecode(channel, K, E, 1, nmax=hfs_nr.N_MAX_LOG, iil=True)
        return np.asarray(block, dtype=int), "py3gpp rate recovery and SC"
    return hfs_nr.sc_decode(soft_bits, K), f"py3gpp SC on own frozen set, N={N}"


def list_rntis(table, rnti_list):
    entries = range(8 * rnti_list, 8 * rnti_list + 8)
    return [table[e][0] for e in entries if table[e][1]]


def descriptor_valid(desc, llr_count):
    first_cce, level, A, rnti_list = desc
    return (level in hfs_nr.AGG_LEVELS
            and hfs_nr.PAYLOAD_MIN <= A <= hfs_nr.PAYLOAD_MAX
            and A + hfs_nr.CRC_LENGTH <= level * hfs_nr.CCE_SOFT_BITS
            and (first_cce + level) * hfs_nr.CCE_SOFT_BITS <= llr_count
            and 0 <= rnti_list <= 3)


# ----------------------------------------------------------------------------
# Job checks
# ----------------------------------------------------------------------------

def check_format(name, job, tally):
    llr = job["llr"]

    def common():
        problems = []
        if job.get("mode") not in ("pdcch", "pbch"):
            problems.append(f"mode {job.get('mode')}")
        if not 1 <= job.get("list_size", 0) <= 8:
            problems.append(f"list_size {job.get('list_size')}")
        if not 0 <= job.get("budget", -1) <= 63:
            problems.append(f"budget {job.get('budget')}")
        if len(llr) != job.get("llr_count", -1):
            problems.append("LLR count")
        if len(llr) and (llr.min() < hfs_nr.LLR_MIN or llr.max() > hfs_nr.LLR_MAX):
            problems.append("LLR outside -32..31")
        if len(llr) > hfs_nr.CORESET_CCES * hfs_nr.CCE_SOFT_BITS:
            problems.append("more LLRs than 32 CCEs")
        if len(job["desc"]) > 48:
            problems.append("more than 48 descriptors")
        for entry, value, enable in job["rnti"]:
            if not (0 <= entry < 32 and 0 <= value <= 0xFFFF and enable in (0, 1)):
                problems.append(f"rnti line {entry}")
        if job["mode"] == "pdcch":
            indices = sorted(t[0] for t in job["truth"])
            if indices != list(range(len(job["desc"]))):
                problems.append("truth lines do not match descriptors one to one")
        else:
            if job["desc"] or len(llr) != hfs_nr.PBCH_E or len(job["truth"]) != 1:
                problems.append("PBCH job needs no descriptor, 864 LLRs, one truth")
        for truth in job["truth"]:
            if truth[1] not in TRUTH_KINDS:
                problems.append(f"truth kind {truth[1]}")
        return not problems, ", ".join(problems)

    tally.guarded(f"{name} format", common)


def check_pdcch(name, job, tally):
    table = hfs_nr.rnti_table(job)
    llr = job["llr"]
    for truth in sorted(job["truth"], key=lambda t: t[0]):
        index, kind = truth[0], truth[1]
        if kind == "any":
            continue
        desc = job["desc"][index]
        first_cce, level, A, rnti_list = desc
        label = f"{name} desc {index} ({first_cce} {level} {A} {rnti_list}) {kind}"

        def one_check(kind=kind, truth=truth, desc=desc):
            first_cce, level, A, rnti_list = desc
            configured = list_rntis(table, rnti_list)
            if not descriptor_valid(desc, len(llr)) or not configured:
                return kind == "absent", "invalid descriptor"
            start = first_cce * hfs_nr.CCE_SOFT_BITS
            soft_bits = llr[start:start + level * hfs_nr.CCE_SOFT_BITS]
            block, decoder = decode_candidate(soft_bits, A)
            passing = [r for r in configured if hfs_nr.crc_passes(block, A, r)]
            if kind == "absent":
                found = ", ".join(f"{r:04x}" for r in passing)
                return not passing, decoder + (f", CRC passes {found}" if passing else "")
            rnti, bits = truth[2], truth[3]
            problems = []
            if rnti not in configured:
                problems.append(f"RNTI {rnti:04x} not enabled in list {rnti_list}")
            if len(bits) != A:
                problems.append(f"{len(bits)} truth bits for A = {A}")
            elif not np.array_equal(block[:A], bits):
                problems.append("payload differs")
            if not hfs_nr.crc_passes(block, A, rnti):
                problems.append(f"CRC fails under {rnti:04x}")
            return not problems, decoder + "".join(", " + p for p in problems)

        tally.guarded(label, one_check)


def check_pbch(name, job, tally):
    truth = job["truth"][0]

    def one_check():
        if truth[0] != 0 or truth[1] != "found":
            return False, "PBCH truth must be 'truth 0 found'"
        block, crc = nrBCHDecode(job["llr"].astype(float), job["list_size"])
        problems = []
        if not np.array_equal(np.asarray(block, dtype=int), truth[3]):
            problems.append("bits differ")
        if np.any(np.asarray(crc) != 0):
            problems.append("CRC fails")
        return not problems, "nrBCHDecode" + "".join(", " + p for p in problems)

    tally.guarded(f"{name} pbch found", one_check)


def check_regenerated(folder, tally):
    """The committed files are exactly what gen_cases writes."""
    for name, job in gen_cases.all_jobs():
        path = folder / name

        def same(path=path, job=job):
            if not path.exists():
                return False, "missing"
            return path.read_text(encoding="ascii") == hfs_nr.format_job(job), ""

        tally.guarded(f"{name} matches gen_cases.py", same)


# ----------------------------------------------------------------------------
# Construction sweep
# ----------------------------------------------------------------------------

# Mother code length and rate-matching switch per level at the ports
EXPECTED_N = {1: 128, 2: 256, 4: 512, 8: 512, 16: 512}
LAST_PUNCTURED_A = {1: 23, 2: 70, 4: hfs_nr.PAYLOAD_MAX}


def check_sweep(tally):
    """Every (level, A) of the ports: N, mode, py3gpp repetition, round trip."""
    rng = np.random.default_rng(7)
    for level in hfs_nr.AGG_LEVELS:
        E = level * hfs_nr.CCE_SOFT_BITS

        def one_level(level=level, E=E):
            problems = []
            sizes = [A for A in range(hfs_nr.PAYLOAD_MIN, hfs_nr.PAYLOAD_MAX + 1)
                     if A + hfs_nr.CRC_LENGTH <= E]
            for A in sizes:
                K = A + hfs_nr.CRC_LENGTH
                N = 2 ** hfs_nr.mother_code_log2(K, E)
                mode = hfs_nr.rate_matching_mode(K, E, N)
                if N != EXPECTED_N[level]:
                    problems.append(f"A={A} N={N}")
                if level <= 4:
                    wanted = "puncturing" if A <= LAST_PUNCTURED_A[level] else "shortening"
                else:
                    wanted = "repetition"
                if mode != wanted:
                    problems.append(f"A={A} {mode}")
                payload = rng.integers(0, 2, A)
                rnti = int(rng.integers(0, 0x10000))
                # dci_encode asserts equality with py3gpp for repetition
                coded = hfs_nr.dci_encode(payload, rnti, E)
                block, _ = decode_candidate(1 - 2 * coded, A)
                if not (np.array_equal(block[:A], payload)
                        and hfs_nr.crc_passes(block, A, rnti)):
                    problems.append(f"A={A} round trip")
            detail = f"{len(sizes)} sizes, N={EXPECTED_N[level]}"
            return not problems, detail + "".join(", " + p for p in problems[:5])

        tally.guarded(f"sweep level {level}", one_level)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("jobs", nargs="*", type=pathlib.Path)
    parser.add_argument("--no-sweep", action="store_true",
                        help="skip the construction sweep over every (level, A)")
    arguments = parser.parse_args()

    tally = Tally()
    paths = arguments.jobs or sorted(CASES_FOLDER.glob("*.job"))
    if not paths:
        tally.record(False, f"no job files in {CASES_FOLDER}")
    if not arguments.jobs:
        check_regenerated(CASES_FOLDER, tally)

    for path in paths:
        try:
            job = hfs_nr.read_job(path)
        except (OSError, ValueError) as error:
            tally.record(False, f"{path.name} parse: {error}")
            continue
        check_format(path.name, job, tally)
        if job.get("mode") == "pbch":
            check_pbch(path.name, job, tally)
        else:
            check_pdcch(path.name, job, tally)

    if not arguments.no_sweep:
        check_sweep(tally)

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
