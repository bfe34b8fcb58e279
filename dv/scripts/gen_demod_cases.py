#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_demod_cases.py : committed demodulator chain cases
# ----------------------------------------------------------------------------
"""Write the demod_*.load case files of dv/tests/cases from fixed seeds.

Usage: python3 dv/scripts/gen_demod_cases.py [--out folder] [case ...]
"""

import argparse
import dataclasses
import pathlib
import sys

import numpy as np

import hfs_nr
import hfs_pdcch
from hfs_pdcch import Coreset, map_of

ES_N0_DB         = 10.0
LIST_ENTRIES     = 8
MAX_DESCRIPTORS  = 48

OUTPUT_FOLDER    = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
GENERATOR        = "dv/scripts/gen_demod_cases.py"

# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

# A plan entry is (kind, level, A, reference). The reference is the RNTI table
# entry of a clean or foreign DCI and the descriptor's RNTI list otherwise.
#   clean    DCI under a table RNTI, scrambled as its level's image
#   foreign  DCI under a table RNTI, scrambled with another n_ID
#   wrong    DCI under an RNTI that is not in the table
#   noise    no DCI on the candidate's CCEs


@dataclasses.dataclass(frozen=True)
class Case:
    name: str
    purpose: str
    coreset: Coreset
    channel: str
    seed: int
    list_size: int
    rntis: dict
    scrambling: dict
    plan: tuple
    es_n0_db: float = ES_N0_DB


CASES = (
    Case("demod_coreset0",
         "CORESET 0 of 48 RBs, interleaved L_b 6 R 2, n_shift 500 above N_B 8",
         Coreset(group_map=0xFF, duration=1, interleaved=1, bundle_size=6,
                 interleaver_size=2, shift=500, dmrs_id=500, slot=3, antennas=2,
                 window=3, llr_scale=5),
         "rayleigh", 101, 8,
         {0: 0xFFFF, 1: 0xFFFE, 8: 0x4601},
         {4: (0, 500), 1: (0, 500)},
         (("clean", 4, 39, 0), ("clean", 1, 20, 1), ("clean", 1, 24, 8),
          ("wrong", 1, 24, 1), ("noise", 1, 20, 0))),

    Case("demod_full_d1",
         "32 CCEs on one symbol, non-interleaved, every level, one antenna",
         Coreset(group_map=0xFFFFFFFF, duration=1, crb_offset=10, slot=7, dmrs_id=1001,
                 antennas=1, window=5, precoder_all=1),
         "awgn", 102, 4,
         {0: 0x1234, 1: 0x8001, 8: 0xFFFF, 24: 0x0042},
         {16: (0, 1001), 8: (0x1234, 1001), 4: (0xC0DE, 77), 2: (0x8001, 65535),
          1: (0, 1001)},
         (("clean", 16, 100, 8), ("clean", 8, 60, 0), ("clean", 4, 44, 1),
          ("clean", 2, 40, 24), ("wrong", 1, 24, 0), ("noise", 1, 24, 1))),

    Case("demod_split_d2",
         "non-contiguous groups on two symbols, all contiguous RBs as regions",
         Coreset(group_map=map_of((0, 1, 2, 5, 6, 9, 13, 14)), duration=2, crb_offset=24,
                 slot=12, dmrs_id=77, antennas=2, window=3, precoder_all=1, llr_scale=4),
         "rayleigh", 103, 2,
         {0: 0x2001, 1: 0x2002, 2: 0x2003, 9: 0xFFFE},
         {8: (0x2001, 77), 4: (0, 77), 1: (0x2002, 9)},
         (("clean", 8, 57, 0), ("clean", 4, 40, 2), ("clean", 1, 16, 9),
          ("clean", 1, 30, 1), ("wrong", 1, 30, 0), ("noise", 1, 16, 1))),

    Case("demod_il2r3_d2",
         "interleaved L_b 2 R 3, n_shift 0, one-RB regions, four antennas",
         Coreset(group_map=0xFF00, duration=2, interleaved=1, bundle_size=2,
                 interleaver_size=3, shift=0, crb_offset=3, antennas=4, window=5,
                 llr_scale=2),
         "rayleigh", 104, 8,
         {0: 0x00A1, 1: 0x7FFF, 8: 0xBEEF},
         {8: (0xBEEF, 0), 4: (0, 0), 2: (0xFFFF, 65535), 1: (0x00A1, 12)},
         (("clean", 8, 90, 8), ("clean", 4, 52, 0), ("clean", 2, 45, 1),
          ("noise", 1, 12, 0), ("wrong", 1, 12, 1))),

    Case("demod_il3r6_d3",
         "interleaved L_b 3 R 6 on three symbols, n_shift 1007, all contiguous RBs",
         Coreset(group_map=0xFFC, duration=3, interleaved=1, bundle_size=3,
                 interleaver_size=6, shift=1007, slot=19, dmrs_id=1007, antennas=2,
                 window=5, precoder_all=1, llr_scale=4),
         "rayleigh", 105, 8,
         {0: 0x3A3A, 1: 0x0010, 16: 0x5555, 17: 0xFFFF},
         {16: (0x3A3A, 1007), 8: (0, 1007), 2: (0x5555, 4242), 1: (0, 1007)},
         (("clean", 16, 140, 0), ("clean", 8, 99, 1), ("clean", 2, 35, 16),
          ("clean", 1, 12, 17), ("wrong", 1, 12, 2), ("noise", 1, 20, 2))),

    Case("demod_il6r6_ecp",
         "interleaved L_b 6 R 6, extended CP from symbol 9, n_shift equal to N_B",
         Coreset(group_map=0xF << 40, duration=3, first_symbol=9, extended_cp=1,
                 interleaved=1, bundle_size=6, interleaver_size=6, shift=12,
                 crb_offset=5, slot=33, dmrs_id=12345, antennas=4, window=1,
                 llr_scale=8),
         "rayleigh", 106, 1,
         {0: 0x6000, 8: 0x6001},
         {8: (0x6000, 12345), 2: (0, 12345), 1: (0x6001, 3)},
         (("clean", 8, 64, 0), ("wrong", 2, 20, 0), ("clean", 1, 33, 8),
          ("noise", 1, 33, 1))),

    Case("demod_il2r2_fallback",
         "interleaved L_b 2 R 2 on one symbol with W 1, so the fallback variance is used",
         Coreset(group_map=map_of((3, 4, 10, 20, 21, 40, 41, 44)), duration=1, interleaved=1,
                 bundle_size=2, interleaver_size=2, shift=23, slot=5, dmrs_id=321,
                 antennas=2, window=1, llr_scale=8),
         "rayleigh", 107, 4,
         {0: 0x0B0B, 1: 0xFFFF},
         {4: (0, 321), 2: (0, 321), 1: (0x0B0B, 321)},
         (("clean", 4, 50, 0), ("clean", 1, 18, 1), ("wrong", 1, 18, 0),
          ("noise", 2, 30, 0))),

    Case("demod_il6r3_a3",
         "interleaved L_b 6 R 3, n_shift 274, three antennas, LLRs mostly saturated",
         Coreset(group_map=map_of((0, 1, 2, 3, 8, 9, 10, 11, 30, 31, 32, 33)), duration=2,
                 interleaved=1, bundle_size=6, interleaver_size=3, shift=274, slot=11,
                 dmrs_id=500, antennas=3, window=3, precoder_all=1),
         "rayleigh", 108, 8,
         {0: 0x1111, 24: 0x2222, 25: 0x3333},
         {16: (0, 500), 4: (0x2222, 500), 2: (0x3333, 65000), 1: (0, 500)},
         (("clean", 16, 80, 0), ("clean", 4, 70, 24), ("clean", 2, 28, 25),
          ("wrong", 1, 28, 3), ("noise", 1, 40, 0))),

    Case("demod_single_cce",
         "one CCE in the highest group, one candidate of level 1",
         Coreset(group_map=1 << 44, duration=1, slot=1, dmrs_id=44, antennas=2, window=5,
                 llr_scale=6),
         "awgn", 109, 2,
         {0: 0xABCD},
         {1: (0xABCD, 44)},
         (("clean", 1, 25, 0),)),

    Case("demod_nonint_d3_a4",
         "non-interleaved on the last three symbols, four antennas, W 1",
         Coreset(group_map=0x3FF << 20, duration=3, first_symbol=11, crb_offset=60, slot=19,
                 dmrs_id=65535, antennas=4, window=1, llr_scale=8),
         "rayleigh", 110, 4,
         {0: 0xC001, 8: 0xC002, 16: 0xFFFF},
         {16: (0xC001, 65535), 8: (0, 65535), 4: (0, 65535), 1: (0xFFFF, 0)},
         (("clean", 16, 120, 0), ("clean", 8, 45, 8), ("noise", 4, 60, 2),
          ("clean", 1, 12, 16), ("wrong", 1, 12, 1))),

    Case("demod_split_n32",
         "32 CCEs over four runs of groups, a full RNTI list and a foreign scrambling",
         Coreset(group_map=map_of((1, 2, 3, 4, 6, 7, 8, 9, 12, 13, 14, 15, 36, 37, 38, 39)),
                 duration=2, antennas=1, window=3, llr_scale=12),
         "awgn", 111, 8,
         {0: 0x0100, 1: 0x0101, 2: 0x0102, 3: 0x0103, 4: 0x0104, 5: 0x0105, 6: 0x0106,
          7: 0x0107},
         {8: (0x0101, 0), 4: (0x0202, 1), 2: (0x0303, 2), 1: (0x0404, 3)},
         (("clean", 8, 66, 0), ("clean", 4, 41, 1), ("clean", 4, 100, 2),
          ("clean", 2, 60, 3), ("clean", 2, 13, 4), ("clean", 1, 36, 5),
          ("clean", 1, 20, 6), ("clean", 1, 12, 7), ("foreign", 2, 40, 0),
          ("wrong", 4, 50, 0), ("noise", 2, 40, 0), ("noise", 1, 20, 0))),
)


# ----------------------------------------------------------------------------
# Building a case
# ----------------------------------------------------------------------------

@dataclasses.dataclass
class Built:
    case: Case
    coreset: Coreset
    beats: list
    jobs: list
    grid: np.ndarray
    response: np.ndarray
    noise_variance: float
    scale: float


def place(case, rng):
    """Give every plan entry a first CCE, larger levels first, candidates disjoint."""
    used = np.zeros(case.coreset.n_cce, dtype=bool)
    placed = [None] * len(case.plan)
    order = sorted(range(len(case.plan)), key=lambda i: -case.plan[i][1])
    for index in order:
        level = case.plan[index][1]
        free = [c * level for c in range(case.coreset.n_cce // level)
                if not used[c * level:(c + 1) * level].any()]
        assert free, f"{case.name}: no room for plan entry {index}"
        first_cce = int(rng.choice(free))
        used[first_cce:first_cce + level] = True
        placed[index] = first_cce
    return placed


def wrong_rnti(case, rng):
    while True:
        value = int(rng.integers(1, 0xFFF0))
        if value not in case.rntis.values():
            return value


def check_plan(case):
    coreset = case.coreset
    assert not coreset.problems(), f"{case.name}: {coreset.problems()}"
    clean_entries = {ref for kind, _, _, ref in case.plan if kind == "clean"}
    assert clean_entries == set(case.rntis), f"{case.name}: an entry has no clean DCI"
    lists = {entry // LIST_ENTRIES for entry in case.rntis}
    for kind, level, A, ref in case.plan:
        assert level in case.scrambling, f"{case.name}: level {level} has no image"
        assert hfs_nr.PAYLOAD_MIN <= A <= hfs_nr.PAYLOAD_MAX
        assert A + hfs_nr.CRC_LENGTH <= level * hfs_nr.CCE_SOFT_BITS
        if kind in ("wrong", "noise"):
            assert ref in lists, f"{case.name}: list {ref} is empty"
    assert 1 <= case.list_size <= 8


def build(case):
    check_plan(case)
    coreset = case.coreset
    rng = np.random.default_rng(case.seed)
    placed = place(case, rng)

    # DCIs
    transmissions = []
    outcomes = []
    for (kind, level, A, ref), first_cce in zip(case.plan, placed):
        n_rnti, n_id = case.scrambling[level]
        rnti_list = ref // LIST_ENTRIES if kind in ("clean", "foreign") else ref
        payload = rng.integers(0, 2, A)
        if kind == "noise":
            outcomes.append((first_cce, level, A, rnti_list, None))
            continue
        if kind == "wrong":
            crc_rnti = wrong_rnti(case, rng)
        else:
            crc_rnti = case.rntis[ref]
        if kind == "foreign":
            n_id = (n_id + 1) % 2 ** 16
        symbols = hfs_pdcch.pdcch_symbols(payload, crc_rnti, level, n_rnti, n_id)
        transmissions.append((first_cce, level, symbols))
        found = (crc_rnti, payload) if kind == "clean" else None
        outcomes.append((first_cce, level, A, rnti_list, found))

    # Channel and input
    grid = hfs_pdcch.transmit_grid(coreset, transmissions)
    if case.channel == "rayleigh":
        response = hfs_pdcch.rayleigh_response(coreset, rng)
    else:
        response = hfs_pdcch.flat_response(coreset)
    n0 = 10.0 ** (-case.es_n0_db / 10.0)
    received = hfs_pdcch.receive(grid, response, n0, rng)
    scale = hfs_pdcch.input_scale(received)
    beats = hfs_pdcch.pack_beats(hfs_pdcch.quantise_input(received, scale))

    # The fallback register holds the true variance in input units squared
    coreset = dataclasses.replace(coreset, fallback=int(round(n0 * scale ** 2)))

    # One job per level, descriptors in CCE order
    jobs = []
    for level in sorted(case.scrambling, reverse=True):
        members = sorted((o for o in outcomes if o[1] == level), key=lambda o: o[0])
        if members:
            jobs.append((level, *case.scrambling[level], members))
            assert len(members) <= MAX_DESCRIPTORS
    return Built(case, coreset, beats, jobs, grid, response, n0, scale)


# ----------------------------------------------------------------------------
# Case file text
# ----------------------------------------------------------------------------

def payload_hex(bits):
    digits = (len(bits) + 3) // 4
    return f"{int(''.join(str(int(b)) for b in bits), 2):0{digits}x}"


def format_case(built):
    case = built.case
    lines = [f"# generated by {GENERATOR}",
             f"# {case.purpose}",
             f"# {case.channel} channel at Es/N0 {case.es_n0_db:.1f} dB, seed {case.seed}",
             built.coreset.config_line()]
    lines.extend(f"beat {beat:016x}" for beat in built.beats)
    lines.extend(f"rnti {entry} {value:04x}" for entry, value in sorted(case.rntis.items()))
    lines.append(f"job list_size={case.list_size}")
    for level, n_rnti, n_id, members in built.jobs:
        lines.append(f"image {level} {n_rnti:04x} {n_id}")
        lines.extend(f"desc {first_cce} {level} {A} {rnti_list}"
                     for first_cce, level, A, rnti_list, _ in members)
        for first_cce, level, A, _, found in members:
            if found:
                rnti, payload = found
                lines.append(f"expect {first_cce} {level} {A} found {rnti:04x} "
                             f"{payload_hex(payload)}")
            else:
                lines.append(f"expect {first_cce} {level} {A} none")
    return "\n".join(lines) + "\n"


def case_path(folder, case):
    return pathlib.Path(folder) / f"{case.name}.load"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=OUTPUT_FOLDER)
    parser.add_argument("cases", nargs="*")
    arguments = parser.parse_args()

    known = {case.name for case in CASES}
    unknown = set(arguments.cases) - known
    if unknown:
        parser.error(f"unknown case {', '.join(sorted(unknown))}")

    arguments.out.mkdir(parents=True, exist_ok=True)
    for case in CASES:
        if arguments.cases and case.name not in arguments.cases:
            continue
        built = build(case)
        path = case_path(arguments.out, case)
        path.write_text(format_case(built), encoding="ascii")
        print(f"{path}: {len(built.beats)} beats, {len(built.jobs)} jobs, "
              f"N_CCE {built.coreset.n_cce}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
