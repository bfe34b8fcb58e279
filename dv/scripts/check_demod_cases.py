#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_demod_cases.py : demodulator chain cases against float references
# ----------------------------------------------------------------------------
"""Check the committed demod_*.load cases.

Usage: python3 dv/scripts/check_demod_cases.py [case file ...]
Without arguments every dv/tests/cases/demod_*.load is checked and compared
with what gen_demod_cases.py writes now. Exits non-zero when a check fails.
"""

import argparse
import math
import pathlib
import sys
import traceback

import numpy as np
from py3gpp import nrPRBS

import gen_demod_cases
import hfs_nr
import hfs_pdcch

CASES_FOLDER    = gen_demod_cases.OUTPUT_FOLDER
LEVELS          = hfs_nr.AGG_LEVELS
GOLD_OFFSET     = 1600
LLR_LIMIT       = 31

# The margin decode adds independent noise of the case's own variance, which
# halves the SNR, with this seed.
MARGIN_SEED     = 2718

# An LS estimate of a wrong DMRS is off by about twice the channel energy.
# At 10 dB the right DMRS leaves about 0.1, so 0.5 separates the two.
LS_ERROR_LIMIT  = 0.5

CONFIG_FIELDS = ("map", "duration", "first_symbol", "extended_cp", "interleaved",
                 "bundle_size", "interleaver_size", "precoder_all", "antennas",
                 "crb_offset", "slot", "dmrs_id", "shift", "window", "llr_scale",
                 "fallback")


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
# Case file reader
# ----------------------------------------------------------------------------

def read_case(path):
    case = {"comments": [], "config": None, "beats": [], "rnti": {}, "list_size": None,
            "jobs": []}
    with open(path, encoding="ascii") as handle:
        for line_number, line in enumerate(handle, 1):
            text = line.strip()
            if text.startswith("#"):
                case["comments"].append(text)
                continue
            tokens = text.split()
            if not tokens:
                continue
            key = tokens[0]
            where = f"{path}:{line_number}"
            if key == "config":
                fields = dict(token.split("=", 1) for token in tokens[1:])
                if tuple(fields) != CONFIG_FIELDS:
                    raise ValueError(f"{where}: config fields {tuple(fields)}")
                case["config"] = {name: int(value, 0) for name, value in fields.items()}
            elif key == "beat":
                if len(tokens) != 2 or len(tokens[1]) != 16:
                    raise ValueError(f"{where}: beat needs 16 hex digits")
                case["beats"].append(int(tokens[1], 16))
            elif key == "rnti":
                if len(tokens) != 3 or len(tokens[2]) != 4:
                    raise ValueError(f"{where}: rnti needs an entry and 4 hex digits")
                case["rnti"][int(tokens[1])] = int(tokens[2], 16)
            elif key == "job":
                name, value = tokens[1].split("=")
                if name != "list_size":
                    raise ValueError(f"{where}: job needs list_size")
                case["list_size"] = int(value)
            elif key == "image":
                case["jobs"].append({"level": int(tokens[1]), "n_rnti": int(tokens[2], 16),
                                     "n_id": int(tokens[3]), "desc": [], "expect": []})
            elif key == "desc":
                case["jobs"][-1]["desc"].append(tuple(int(t) for t in tokens[1:5]))
            elif key == "expect":
                first_cce, level, A = (int(t) for t in tokens[1:4])
                if tokens[4] == "found":
                    value = int(tokens[6], 16)
                    bits = np.array([value >> (A - 1 - i) & 1 for i in range(A)], dtype=int)
                    if len(tokens[6]) != (A + 3) // 4 or value >> A:
                        raise ValueError(f"{where}: payload width")
                    outcome = ("found", int(tokens[5], 16), bits)
                elif tokens[4] == "none" and len(tokens) == 5:
                    outcome = ("none",)
                else:
                    raise ValueError(f"{where}: expect ends in found or none")
                case["jobs"][-1]["expect"].append(((first_cce, level, A), outcome))
            else:
                raise ValueError(f"{where}: unknown item {key}")
    return case


def input_res(config, beats):
    """Received REs (RB, symbol, antenna, subcarrier) from the beats, in input order."""
    antennas = config["antennas"]
    duration = config["duration"]
    n_rb = 6 * bin(config["map"]).count("1")
    res = np.zeros((n_rb, duration, antennas, 12), dtype=complex)
    index = 0
    for rb in range(n_rb):
        for symbol in range(duration):
            for antenna in range(antennas):
                for pair in range(6):
                    beat = beats[index]
                    index += 1
                    for half in range(2):
                        word = beat >> (32 * half) & 0xFFFFFFFF
                        in_phase = (word & 0xFFFF) - (word & 0x8000) * 2
                        quadrature = (word >> 16) - (word >> 31) * 0x10000
                        res[rb, symbol, antenna, 2 * pair + half] = complex(in_phase, quadrature)
    return res


def coreset_of(config):
    values = dict(config)
    values["group_map"] = values.pop("map")
    return hfs_pdcch.Coreset(**values)


# ----------------------------------------------------------------------------
# Independent references
# ----------------------------------------------------------------------------

def gold(c_init, length):
    """Gold sequence written out from its recursions, for comparison with nrPRBS."""
    total = length + GOLD_OFFSET
    x1 = [0] * (total + 31)
    x2 = [0] * (total + 31)
    x1[0] = 1
    for i in range(31):
        x2[i] = c_init >> i & 1
    for i in range(total):
        x1[i + 31] = x1[i + 3] ^ x1[i]
        x2[i + 31] = x2[i + 3] ^ x2[i + 2] ^ x2[i + 1] ^ x2[i]
    return np.array([x1[i + GOLD_OFFSET] ^ x2[i + GOLD_OFFSET] for i in range(length)])


def crbs_of(config):
    groups = [g for g in range(45) if config["map"] >> g & 1]
    return np.array([config["crb_offset"] + 6 * g + j for g in groups for j in range(6)])


def dmrs_reference(config, symbol):
    """Pilots (N_RB, 3) of one CORESET symbol from the written-out sequence."""
    slot_symbols = 12 if config["extended_cp"] else 14
    s = config["first_symbol"] + symbol
    n_id = config["dmrs_id"]
    c_init = (2 ** 17 * (slot_symbols * config["slot"] + s + 1) * (2 * n_id + 1)
              + 2 * n_id) % 2 ** 31
    crbs = crbs_of(config)
    bits = gold(c_init, 6 * int(crbs.max()) + 6)
    m = 3 * crbs[:, None] + np.arange(3)[None, :]
    pilots = ((1 - 2 * bits[2 * m]) + 1j * (1 - 2 * bits[2 * m + 1])) / math.sqrt(2.0)
    return c_init, bits, pilots


def owner_table(config):
    """Bundle owner of every bundle position, with the interleaver unrolled."""
    duration = config["duration"]
    bundle_size = config["bundle_size"] if config["interleaved"] else 6
    n_reg = 6 * bin(config["map"]).count("1") * duration
    bundles = n_reg // bundle_size
    owners = [None] * bundles
    for x in range(bundles):
        if config["interleaved"]:
            size = config["interleaver_size"]
            columns = n_reg // (bundle_size * size)
            c, r = divmod(x, size)
            position = (r * columns + c + config["shift"]) % bundles
        else:
            position = x
        owners[position] = x * bundle_size // 6
    return owners, bundle_size


def candidate_order(config, candidate, level):
    """(RB, symbol, subcarrier) of a candidate's data REs, symbol first, then bundle."""
    owners, bundle_size = owner_table(config)
    duration = config["duration"]
    rbs = bundle_size // duration
    order = []
    for symbol in range(duration):
        for bundle, owner in enumerate(owners):
            if candidate * level <= owner < (candidate + 1) * level:
                for rb in range(bundle * rbs, (bundle + 1) * rbs):
                    order.extend((rb, symbol, k) for k in hfs_pdcch.DATA_SUBCARRIERS)
    return np.array(order, dtype=int)


# ----------------------------------------------------------------------------
# Float receiver
# ----------------------------------------------------------------------------

def ls_response(config, received):
    """Per-antenna channel from the pilots, mean over symbols, linear in frequency.

    Runs of adjacent CRBs are interpolated separately, and the ends hold the
    nearest pilot.
    """
    crbs = crbs_of(config)
    estimates = np.zeros((config["duration"], received.shape[0], received.shape[2], 3),
                         dtype=complex)
    for symbol in range(config["duration"]):
        pilots = dmrs_reference(config, symbol)[2]
        estimates[symbol] = (received[:, symbol, :, list(hfs_pdcch.DMRS_SUBCARRIERS)]
                             .transpose(1, 2, 0) * np.conj(pilots)[:, None, :])
    mean = estimates.mean(axis=0)

    response = np.zeros((received.shape[2], received.shape[0], 12), dtype=complex)
    breaks = np.flatnonzero(np.diff(crbs) != 1) + 1
    for run in np.split(np.arange(len(crbs)), breaks):
        pilot_at = (12 * crbs[run][:, None] + np.array(hfs_pdcch.DMRS_SUBCARRIERS)).ravel()
        all_at = (12 * crbs[run][:, None] + np.arange(12)).ravel()
        for antenna in range(received.shape[2]):
            values = mean[run, antenna, :].ravel()
            shape = (len(run), 12)
            response[antenna, run] = (np.interp(all_at, pilot_at, values.real)
                                      + 1j * np.interp(all_at, pilot_at, values.imag)
                                      ).reshape(shape)
    return response


def combined_llrs(received, response, variance):
    """Max-log LLRs of every RE after MRC, shape (RB, symbol, subcarrier, 2)."""
    z = np.einsum("anK,nsaK->nsK", np.conj(response), received)
    scale = 2.0 * math.sqrt(2.0) / variance
    return np.stack([z.real * scale, z.imag * scale], axis=-1)


def image(config, llrs, level, n_rnti, n_id):
    """Descrambled soft bits of every candidate of a level, in CCE slots."""
    n_cce = bin(config["map"]).count("1") * config["duration"]
    length = level * hfs_nr.CCE_SOFT_BITS
    scrambling = gold((n_rnti * 2 ** 16 + n_id) % 2 ** 31, length)
    sign = 1 - 2 * scrambling
    soft = np.zeros(n_cce * hfs_nr.CCE_SOFT_BITS)
    for candidate in range(n_cce // level):
        order = candidate_order(config, candidate, level)
        bits = llrs[order[:, 0], order[:, 1], order[:, 2]].reshape(-1)
        soft[candidate * length:(candidate + 1) * length] = bits * sign
    return soft


def six_bit(soft, llr_scale):
    return np.clip(np.rint(soft * llr_scale / 16.0), -LLR_LIMIT, LLR_LIMIT)


def decode_outcome(soft, first_cce, level, A, rntis):
    """Enabled RNTIs whose CRC passes, and the decoded payload."""
    start = first_cce * hfs_nr.CCE_SOFT_BITS
    block = hfs_nr.sc_decode(soft[start:start + level * hfs_nr.CCE_SOFT_BITS],
                             A + hfs_nr.CRC_LENGTH)
    return [r for r in rntis if hfs_nr.crc_passes(block, A, r)], block[:A]


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def check_regenerated(tally):
    """Every committed case is exactly what the generator writes."""
    built = {}
    committed = {p.name for p in CASES_FOLDER.glob("demod_*.load")}
    for case in gen_demod_cases.CASES:
        path = gen_demod_cases.case_path(CASES_FOLDER, case)
        committed.discard(path.name)

        def same(path=path, case=case):
            built[path.name] = gen_demod_cases.build(case)
            if not path.exists():
                return False, "missing"
            text = gen_demod_cases.format_case(built[path.name])
            return path.read_text(encoding="ascii") == text, ""

        tally.guarded(f"{path.name} matches gen_demod_cases.py", same)
    for name in sorted(committed):
        tally.record(False, f"{name} is not written by gen_demod_cases.py")
    return built


def check_format(name, case, tally):
    def well_formed():
        problems = []
        config = case["config"]
        if not case["comments"] or "gen_demod_cases.py" not in case["comments"][0]:
            problems.append("first comment does not name the generator")
        coreset = coreset_of(config)
        problems.extend(coreset.problems())
        if len(case["beats"]) != coreset.beats:
            problems.append(f"{len(case['beats'])} beats for B = {coreset.beats}")
        if not 1 <= (case["list_size"] or 0) <= 8:
            problems.append("list size")
        levels = [job["level"] for job in case["jobs"]]
        if len(set(levels)) != len(levels) or not set(levels) <= set(LEVELS):
            problems.append(f"image levels {levels}")

        lists = {entry // 8 for entry in case["rnti"]}
        found_entries = set()
        found_cces = []
        for job in case["jobs"]:
            keys = [d[:3] for d in job["desc"]]
            if sorted(keys) != sorted(k for k, _ in job["expect"]) or len(set(keys)) != len(keys):
                problems.append(f"image {job['level']} desc and expect lines differ")
            if len(job["desc"]) > 48:
                problems.append(f"image {job['level']} has over 48 descriptors")
            for first_cce, level, A, rnti_list in job["desc"]:
                if (level != job["level"] or first_cce % level
                        or first_cce + level > coreset.n_cce
                        or not hfs_nr.PAYLOAD_MIN <= A <= hfs_nr.PAYLOAD_MAX
                        or A + hfs_nr.CRC_LENGTH > level * hfs_nr.CCE_SOFT_BITS
                        or rnti_list not in lists):
                    problems.append(f"desc {first_cce} {level} {A} {rnti_list}")
            for (first_cce, level, A), outcome in job["expect"]:
                if outcome[0] != "found":
                    continue
                found_cces.append(set(range(first_cce, first_cce + level)))
                rnti_list = [d[3] for d in job["desc"] if d[:3] == (first_cce, level, A)][0]
                entries = [e for e, v in case["rnti"].items()
                           if e // 8 == rnti_list and v == outcome[1]]
                if not entries:
                    problems.append(f"found {outcome[1]:04x} is not in list {rnti_list}")
                found_entries.update(entries)
        if found_entries != set(case["rnti"]):
            problems.append("an RNTI entry has no clean DCI")
        for i, cces in enumerate(found_cces):
            if any(cces & other for other in found_cces[i + 1:]):
                problems.append("clean DCIs overlap")
        return not problems, ", ".join(problems)

    tally.guarded(f"{name} format", well_formed)


def check_dmrs(name, case, built, tally):
    """Written-out Gold sequence against nrPRBS, then the pilots of the grid and beats."""
    config = case["config"]

    def pilots():
        problems = []
        for symbol in range(config["duration"]):
            c_init, bits, reference = dmrs_reference(config, symbol)
            if not np.array_equal(bits, nrPRBS(c_init, len(bits)).astype(int)):
                problems.append(f"symbol {symbol} sequence differs from nrPRBS")
            sent = built.grid[:, symbol, list(hfs_pdcch.DMRS_SUBCARRIERS)]
            if not np.allclose(sent, reference, atol=1e-12):
                problems.append(f"symbol {symbol} pilots differ")
        return not problems, ", ".join(problems)

    def received():
        y = input_res(config, case["beats"])
        truth = built.response * built.scale
        estimate = ls_response(config, y)
        error = np.mean(np.abs(estimate - truth) ** 2) / np.mean(np.abs(truth) ** 2)
        return error < LS_ERROR_LIMIT, f"relative LS error {error:.3f}"

    tally.guarded(f"{name} DMRS of the grid equals nrPRBS", pilots)
    tally.guarded(f"{name} DMRS of the beats", received)


def check_mapping(name, case, tally):
    """Candidate order of the owner table against the TS 38.211 mapping."""
    config = case["config"]
    coreset = coreset_of(config)

    def same_order():
        problems = []
        for level in LEVELS:
            for candidate in range(coreset.n_cce // level):
                from_owners = candidate_order(config, candidate, level)
                from_mapping = hfs_pdcch.candidate_res(coreset, candidate * level, level)
                if not np.array_equal(from_owners, from_mapping):
                    problems.append(f"level {level} candidate {candidate}")
        return not problems, ", ".join(problems) or f"N_CCE {coreset.n_cce}"

    tally.guarded(f"{name} candidate order", same_order)


def check_decodes(name, case, built, tally):
    """Every expect line under four float receivers."""
    config = case["config"]
    y = input_res(config, case["beats"])
    variance = built.noise_variance * built.scale ** 2
    truth = built.response * built.scale
    rng = np.random.default_rng(MARGIN_SEED)
    extra = (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) \
        * math.sqrt(variance / 2.0)

    ls = combined_llrs(y, ls_response(config, y), variance)
    receivers = {
        "perfect": combined_llrs(y, truth, variance),
        "LS": ls,
        "LS 6-bit": ls,
        "perfect -3 dB": combined_llrs(y + extra, truth, 2.0 * variance),
    }

    for job in case["jobs"]:
        images = {}
        for label, llrs in receivers.items():
            soft = image(config, llrs, job["level"], job["n_rnti"], job["n_id"])
            images[label] = six_bit(soft, config["llr_scale"]) if "6-bit" in label else soft

        outcomes = dict(job["expect"])
        for first_cce, level, A, rnti_list in job["desc"]:
            outcome = outcomes[(first_cce, level, A)]
            rntis = [v for e, v in case["rnti"].items() if e // 8 == rnti_list]
            label = (f"{name} image {level} {job['n_rnti']:04x} {job['n_id']} desc "
                     f"{first_cce} {level} {A} {rnti_list} {outcome[0]}")

            def one(first_cce=first_cce, level=level, A=A, rntis=rntis, outcome=outcome):
                failing = []
                for receiver, soft in images.items():
                    passing, payload = decode_outcome(soft, first_cce, level, A, rntis)
                    if outcome[0] == "found":
                        ok = (passing == [outcome[1]]
                              and np.array_equal(payload, outcome[2]))
                    else:
                        ok = not passing
                    if not ok:
                        failing.append(receiver)
                if failing:
                    return False, "fails under " + ", ".join(failing)
                return True, ", ".join(images)

            tally.guarded(label, one)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", type=pathlib.Path)
    arguments = parser.parse_args()

    tally = Tally()
    built = check_regenerated(tally) if not arguments.cases else {}
    paths = arguments.cases or sorted(CASES_FOLDER.glob("demod_*.load"))
    if not paths:
        tally.record(False, f"no demod_*.load files in {CASES_FOLDER}")
    by_name = {gen_demod_cases.case_path(CASES_FOLDER, c).name: c
               for c in gen_demod_cases.CASES}

    for path in paths:
        name = path.name
        try:
            case = read_case(path)
        except (OSError, ValueError, KeyError, IndexError) as error:
            tally.record(False, f"{name} parse: {error}")
            continue
        if name not in by_name:
            tally.record(False, f"{name} has no generator entry")
            continue
        try:
            check_format(name, case, tally)
            check_mapping(name, case, tally)
            if name not in built:
                built[name] = gen_demod_cases.build(by_name[name])
            check_dmrs(name, case, built[name], tally)
            check_decodes(name, case, built[name], tally)
        except Exception as error:  # a crash counts as a failure
            traceback.print_exc()
            tally.record(False, f"{name} raised {type(error).__name__}: {error}")

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
