#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_cases.py : committed blind-search and PBCH job files
# ----------------------------------------------------------------------------
"""Write the job files of dv/tests/cases from fixed seeds.

Run from anywhere: python3 dv/scripts/gen_cases.py [output folder]
"""

import pathlib
import sys

import numpy as np

import hfs_nr

# Clean candidates sit at 6 dB, where about 40 % of their LLRs stay inside the
# 6-bit range and a hard decision errs on 2 % of the bits. Candidates marked
# full use 20 dB, so every one of their LLRs is at full scale.
CLEAN_ES_N0_DB    = 6.0
FULL_ES_N0_DB     = 20.0
NOISE_ES_N0_DB    = CLEAN_ES_N0_DB
PBCH_LOW_ES_N0_DB = -2.0

SI_RNTI          = 0xFFFF
P_RNTI           = 0xFFFE
C_RNTI_MAX       = 0xFFEF

OUTPUT_FOLDER    = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"

# ----------------------------------------------------------------------------
# RNTI tables
# ----------------------------------------------------------------------------

# entry, RNTI name, enable. Entries 0 and 3 hold the same C-RNTI, so one
# decode matches two entries of list 0. Entry 17 holds c0 disabled.
RNTI_LAYOUT = [
    (0,  "c0",  1),
    (1,  "c1",  1),
    (2,  "off", 0),
    (3,  "c0",  1),
    (4,  "c2",  1),
    (8,  "si",  1),
    (9,  "p",   1),
    (10, "c1",  1),
    (16, "c2",  1),
    (17, "c0",  0),
]

# ----------------------------------------------------------------------------
# CORESET layouts
# ----------------------------------------------------------------------------

# Sizes given as a name are drawn from the job's seed. Every CCE that no
# transmission covers carries noise only.

# first CCE, level, size, RNTI name, channel
BLIND_TRANSMISSIONS = [
    (0,  1,  23,     "c0",  "clean"),
    (1,  1,  24,     "p",   "clean"),
    (2,  2,  70,     "c1",  "clean"),
    (4,  2,  71,     "c1",  "full"),
    (7,  1,  "wrong", "x",  "clean"),
    (8,  4,  140,    "c2",  "clean"),
    (12, 2,  "off",  "off", "clean"),
    (16, 16, "big",  "si",  "full"),
]

# first CCE, level, size, RNTI list, truth, note
BLIND_DESCRIPTORS = [
    (0,  1,  23,      0, "found",  "level 1 puncturing, 16K = 752 <= 7E = 756"),
    (1,  1,  24,      1, "found",  "level 1 shortening, 16K = 768 > 7E"),
    (2,  2,  70,      0, "found",  "level 2 puncturing, 16K = 1504 <= 7E = 1512"),
    (4,  2,  71,      1, "found",  "level 2 shortening at full scale"),
    (6,  1,  "wrong", 0, "absent", "noise only"),
    (7,  1,  "wrong", 0, "absent", "DCI under an RNTI configured nowhere"),
    (8,  4,  140,     0, "found",  "level 4, K = 164 punctures (switch beyond A = 140)"),
    (12, 2,  "off",   0, "absent", "DCI under the RNTI of a disabled entry"),
    (16, 16, "big",   1, "found",  "level 16 repetition beyond 3N at full scale"),
    (16, 8,  "big",   1, "found",  "level 8 over the first half of the level-16 DCI"),
    (24, 8,  "big",   1, "absent", "level 8 over the second half of the level-16 DCI"),
    (16, 8,  "other", 1, "absent", "level 8 inside the level-16 DCI, other size"),
    (0,  1,  23,      2, "absent", "member of hypothesis 0, c0 disabled in list 2"),
    (8,  4,  140,     2, "found",  "member of hypothesis 6 through list 2"),
    (14, 2,  "noise", 2, "absent", "noise only"),
    (12, 4,  "off",   0, "absent", "level 4 over the disabled-RNTI DCI and noise"),
    (0,  2,  23,      0, "absent", "level 2 over two level-1 DCIs"),
    (2,  1,  70,      1, "absent", "level 1 over half of a level-2 DCI"),
    (4,  2,  71,      0, "found",  "member of hypothesis 3 through list 0"),
    (15, 1,  "noise", 1, "absent", "noise only"),
]

LEVEL8_TRANSMISSIONS = [
    (0,  8,  "first", "c0", "clean"),
    (8,  8,  140,     "c1", "full"),
    (16, 4,  12,      "c2", "clean"),
    (20, 2,  40,      "si", "clean"),
    (22, 1,  12,      "p",  "clean"),
    (24, 8,  "wrong", "x",  "clean"),
]

LEVEL8_DESCRIPTORS = [
    (0,  8,  "first", 0, "found",  "level 8 repetition"),
    (0,  16, "first", 0, "any",    "level 16 over two level-8 DCIs, the first of this size"),
    (8,  8,  140,     1, "found",  "level 8 at full scale"),
    (0,  16, 140,     1, "absent", "level 16 over two level-8 DCIs, the second of this size"),
    (16, 4,  12,      2, "found",  "level 4, smallest payload"),
    (20, 2,  40,      1, "found",  "level 2 puncturing"),
    (22, 1,  12,      1, "found",  "level 1, smallest payload"),
    (23, 1,  "noise", 0, "absent", "noise only"),
    (24, 8,  "wrong", 0, "absent", "DCI under an RNTI configured nowhere"),
    (16, 16, "first", 0, "absent", "level 16 over the small DCIs, noise and a level-8 DCI"),
    (16, 8,  12,      2, "absent", "level 8 over the level-4 DCI"),
    (8,  8,  140,     0, "found",  "member of hypothesis 2 through list 0"),
]

BLIND_JOBS = [
    ("blind_l1.job", 1, 101, BLIND_TRANSMISSIONS, BLIND_DESCRIPTORS),
    ("blind_lN.job", 8, 202, BLIND_TRANSMISSIONS, BLIND_DESCRIPTORS),
    ("blind_l4.job", 4, 303, LEVEL8_TRANSMISSIONS, LEVEL8_DESCRIPTORS),
]

# name, list size, seed, Es/N0
PBCH_JOBS = [
    ("pbch_l1.job", 1, 404, CLEAN_ES_N0_DB),
    ("pbch_l8.job", 8, 505, PBCH_LOW_ES_N0_DB),
]

CHANNELS = {"clean": CLEAN_ES_N0_DB, "full": FULL_ES_N0_DB}


# ----------------------------------------------------------------------------
# Job builders
# ----------------------------------------------------------------------------

def draw_rntis(rng):
    values = rng.choice(np.arange(1, C_RNTI_MAX + 1), size=5, replace=False)
    names = ["c0", "c1", "c2", "x", "off"]
    rntis = {name: int(value) for name, value in zip(names, values)}
    rntis["si"] = SI_RNTI
    rntis["p"] = P_RNTI
    return rntis


def draw_sizes(rng):
    """Named payload sizes of a job. 'other' never equals 'big'."""
    big = int(rng.integers(hfs_nr.PAYLOAD_MIN, hfs_nr.PAYLOAD_MAX + 1))
    other = int(rng.integers(hfs_nr.PAYLOAD_MIN, hfs_nr.PAYLOAD_MAX))
    return {
        "big":   big,
        "other": other + (other >= big),
        "first": int(rng.integers(hfs_nr.PAYLOAD_MIN, hfs_nr.PAYLOAD_MAX)),
        "wrong": int(rng.integers(hfs_nr.PAYLOAD_MIN, 85)),
        "off":   int(rng.integers(hfs_nr.PAYLOAD_MIN, 71)),
        "noise": int(rng.integers(hfs_nr.PAYLOAD_MIN, 85)),
    }


def blind_job(name, list_size, seed, transmissions, descriptors):
    rng = np.random.default_rng(seed)
    rntis = draw_rntis(rng)
    sizes = draw_sizes(rng)

    def size_of(size):
        return sizes[size] if isinstance(size, str) else size

    # Noise everywhere, then the DCIs
    soft_bits = hfs_nr.CORESET_CCES * hfs_nr.CCE_SOFT_BITS
    llr = hfs_nr.quantise(hfs_nr.noise_llr(soft_bits, NOISE_ES_N0_DB, rng))
    sent = {}
    for first_cce, level, size, rnti_name, channel in transmissions:
        A = size_of(size)
        E = level * hfs_nr.CCE_SOFT_BITS
        payload = rng.integers(0, 2, A)
        coded = hfs_nr.dci_encode(payload, rntis[rnti_name], E)
        start = first_cce * hfs_nr.CCE_SOFT_BITS
        llr[start:start + E] = hfs_nr.quantise(
            hfs_nr.qpsk_llr(coded, CHANNELS[channel], rng))
        sent[first_cce] = (rntis[rnti_name], payload)

    # Descriptors and truth
    comments = [f"{name} : generated by dv/scripts/gen_cases.py (seed {seed})"]
    desc = []
    truth = []
    for index, (first_cce, level, size, rnti_list, claim, note) in enumerate(descriptors):
        A = size_of(size)
        desc.append((first_cce, level, A, rnti_list))
        comments.append(f"desc {index}: {note}")
        if claim == "found":
            rnti, payload = sent[first_cce]
            truth.append((index, "found", rnti, payload))
        else:
            truth.append((index, claim))

    table = [(entry, rntis[rnti_name], enable)
             for entry, rnti_name, enable in RNTI_LAYOUT]
    return {
        "comments":  comments,
        "mode":      "pdcch",
        "list_size": list_size,
        "budget":    48,
        "rnti":      table,
        "desc":      desc,
        "truth":     truth,
        "llr":       llr,
    }


def pbch_job(name, list_size, seed, es_n0_db):
    rng = np.random.default_rng(seed)
    mib = rng.integers(0, 2, 24)
    frame = int(rng.integers(0, 1024))
    half_frame = int(rng.integers(0, 2))
    cell_id = int(rng.integers(0, 1008))
    coded, block = hfs_nr.pbch_encode(mib, frame, half_frame, cell_id)
    llr = hfs_nr.quantise(hfs_nr.qpsk_llr(coded, es_n0_db, rng))
    comments = [
        f"{name} : generated by dv/scripts/gen_cases.py (seed {seed})",
        f"nrBCH MIB, SFN {frame}, half frame {half_frame}, cell {cell_id}, "
        f"{hfs_nr.PBCH_SSB_BLOCKS} SS blocks, Es/N0 {es_n0_db:g} dB",
        "mib " + hfs_nr.bit_string(mib),
    ]
    return {
        "comments":  comments,
        "mode":      "pbch",
        "list_size": list_size,
        "budget":    48,
        "truth":     [(0, "found", 0, block)],
        "llr":       llr,
    }


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    folder = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else OUTPUT_FOLDER
    folder.mkdir(parents=True, exist_ok=True)
    jobs = [(name, blind_job(name, *rest)) for name, *rest in BLIND_JOBS]
    jobs += [(name, pbch_job(name, *rest)) for name, *rest in PBCH_JOBS]
    for name, job in jobs:
        text = hfs_nr.format_job(job)
        (folder / name).write_text(text, encoding="ascii")
        print(f"{folder / name}: {len(job.get('desc', []))} descriptors, "
              f"{len(job['llr'])} LLRs, {len(text)} bytes")


if __name__ == "__main__":
    main()
