#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_cases.py : committed blind-search, corner and PBCH job files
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

# Level-16 DCIs of the repetition corner sit low enough that every copy,
# the fourth partial one included, carries weight in the sum.
REP16_HIGH_ES_N0_DB = -4.0
REP16_LOW_ES_N0_DB  = -7.0

# Level-8 and level-16 DCIs of the CORESET store cases sit at -3 dB. At 6 dB
# their combined LLRs leave a winning metric of zero, and a wrong row of soft
# bits would seldom change the record.
STORE_REP_ES_N0_DB = -3.0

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

# c0 sits twice in list 0 and twice in list 2, once in list 1 and disabled in
# list 3. c1 sits in list 0 behind a disabled entry of the same value.
RNTI_TWICE_LAYOUT = [
    (0,  "c0",  1),
    (3,  "c0",  1),
    (5,  "c1",  0),
    (6,  "c1",  1),
    (10, "c0",  1),
    (20, "c0",  1),
    (21, "c0",  1),
    (24, "c2",  1),
    (26, "c0",  0),
]

# ----------------------------------------------------------------------------
# CORESET layouts
# ----------------------------------------------------------------------------

# Sizes given as a name are drawn from the job's seed. Every CCE that no
# transmission or fill covers carries noise only. A transmission may name a
# shape applied after quantisation, and a fill overwrites whole CCEs.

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

# Every level at 6 dB in one CORESET, the level-8 DCI being the first half of
# the level-16 one, with both kinds of wrong RNTI and four CCEs of noise.
LEVELS_TRANSMISSIONS = [
    (0,  16, "big",   "c1",  "clean"),
    (16, 4,  140,     "c2",  "clean"),
    (20, 2,  70,      "si",  "clean"),
    (22, 1,  12,      "p",   "clean"),
    (23, 1,  "wrong", "x",   "clean"),
    (24, 4,  "off",   "off", "clean"),
]

LEVELS_DESCRIPTORS = [
    (0,  16, "big",   1, "found",  "level 16 repetition beyond 3N"),
    (0,  8,  "big",   1, "found",  "level 8 over the first half of the level-16 DCI"),
    (8,  8,  "big",   0, "absent", "level 8 over the second half of the level-16 DCI"),
    (16, 4,  140,     0, "found",  "level 4 at the largest payload"),
    (20, 2,  70,      1, "found",  "level 2 puncturing at the switch"),
    (22, 1,  12,      1, "found",  "level 1 at the smallest payload"),
    (23, 1,  "wrong", 0, "absent", "DCI under an RNTI configured nowhere"),
    (24, 4,  "off",   0, "absent", "DCI under the RNTI of a disabled entry"),
    (28, 4,  "noise", 2, "absent", "noise only"),
    (30, 2,  "noise", 1, "absent", "noise only"),
    (31, 1,  "noise", 0, "absent", "noise only"),
    (16, 4,  140,     2, "found",  "member of hypothesis 3 through list 2"),
    (16, 16, "big",   1, "absent", "level 16 over the small DCIs and noise"),
    (20, 1,  70,      1, "absent", "level 1 over half of the level-2 DCI"),
]

# ----------------------------------------------------------------------------
# Corner layouts
# ----------------------------------------------------------------------------

# Half of every DCI's soft bits are zero, so metrics tie at many leaves.
TIES_TRANSMISSIONS = [
    (0,  8, "big", "c0", "full", "half_zero"),
    (8,  4, 140,   "c1", "full", "half_zero"),
    (12, 2, 40,    "c2", "full", "half_zero"),
    (14, 2, 12,    "si", "full", "half_zero"),
]

# first CCE, CCE count, content
TIES_FILLS = [
    (16, 4, "zero"),
    (20, 4, "half_zero"),
]

TIES_DESCRIPTORS = [
    (0,  8, "big",   0, "found",  "level 8 DCI with half its soft bits zero"),
    (8,  4, 140,     0, "found",  "level 4 DCI with half its soft bits zero"),
    (12, 2, 40,      2, "found",  "level 2 DCI with half its soft bits zero"),
    (14, 2, 12,      1, "found",  "level 2 DCI at the smallest payload, half zero"),
    (16, 1, 12,      0, "absent", "every soft bit zero"),
    (16, 2, "noise", 0, "absent", "every soft bit zero"),
    (16, 4, 140,     1, "absent", "every soft bit zero"),
    (20, 4, "other", 0, "absent", "noise with half its soft bits zero"),
    (20, 2, 12,      2, "absent", "noise with half its soft bits zero"),
]

# c0 with its least significant bit flipped fails only the last parity bit,
# and with its most significant bit flipped the first masked one.
CRC_TRANSMISSIONS = [
    (0,  4, "wrong", "c0_lsb", "clean"),
    (4,  4, "first", "c0_msb", "clean"),
    (8,  2, "wrong", "x",      "clean"),
    (10, 8, 140,     "off",    "clean"),
    (18, 1, 30,      "c0",     "clean"),
]

CRC_DESCRIPTORS = [
    (0,  4, "wrong", 0, "absent", "DCI under c0 with its last RNTI bit flipped"),
    (4,  4, "first", 0, "absent", "DCI under c0 with its first RNTI bit flipped"),
    (8,  2, "wrong", 0, "absent", "DCI under an RNTI configured nowhere"),
    (10, 8, 140,     0, "absent", "level 8 DCI under the RNTI of a disabled entry"),
    (18, 1, 30,      0, "found",  "DCI under c0, found beside the others"),
    (19, 1, "noise", 0, "absent", "noise only"),
    (20, 2, "noise", 1, "absent", "noise only"),
    (20, 4, 140,     2, "absent", "noise only, largest payload"),
    (16, 8, "other", 0, "absent", "level 8 over a DCI tail, a level-1 DCI and noise"),
    (4,  4, "wrong", 1, "absent", "other size and list over the flipped-MSB DCI"),
]

FULL_TRANSMISSIONS = [
    (0,  16, "big", "si", "full"),
    (16, 4,  140,   "c2", "full"),
    (20, 1,  24,    "p",  "full"),
    (21, 2,  70,    "c1", "full"),
]

FULL_FILLS = [
    (23, 1, "minus"),
    (24, 2, "plus"),
    (26, 2, "minus"),
    (28, 4, "full_noise"),
]

FULL_DESCRIPTORS = [
    (0,  16, "big",   1, "found",  "level 16 at full scale, copies saturate in the sum"),
    (0,  8,  "big",   1, "found",  "level 8 over the first half, full scale"),
    (16, 4,  140,     0, "found",  "level 4 at full scale"),
    (20, 1,  24,      1, "found",  "level 1 shortening at full scale"),
    (21, 2,  70,      0, "found",  "level 2 puncturing at full scale"),
    (23, 1,  12,      0, "absent", "every soft bit -32"),
    (24, 2,  40,      0, "absent", "every soft bit +31"),
    (26, 2,  "noise", 1, "absent", "every soft bit -32"),
    (28, 4,  140,     2, "absent", "random signs at full scale"),
    (16, 16, "other", 1, "absent", "level 16 over the full-scale tail, sums saturate"),
    (24, 8,  12,      0, "absent", "level 8 over +31, -32 and random full scale"),
]

REP16_TRANSMISSIONS = [
    (0,  16, 140, "c0", REP16_HIGH_ES_N0_DB),
    (16, 16, 12,  "c1", REP16_LOW_ES_N0_DB),
]

REP16_DESCRIPTORS = [
    (0,  16, 140,     0, "found",  "level 16, A = 140, E = 1728 > 3N"),
    (16, 16, 12,      0, "found",  "level 16 at the smallest payload, far below 0 dB"),
    (0,  8,  140,     0, "any",    "level 8 over the first half at low SNR"),
    (0,  16, 12,      1, "absent", "level 16 of another size over the A = 140 DCI"),
    (16, 16, 140,     1, "absent", "level 16 of another size over the A = 12 DCI"),
    (8,  16, "other", 2, "absent", "level 16 across both DCIs"),
]

SWITCH_TRANSMISSIONS = [
    (0, 1, 23, "c0", "clean"),
    (1, 1, 24, "c1", "clean"),
    (2, 2, 70, "c2", "clean"),
    (4, 2, 71, "si", "clean"),
]

SWITCH_DESCRIPTORS = [
    (0, 1, 23, 0, "found",  "level 1, A = 23, last punctured size"),
    (1, 1, 24, 0, "found",  "level 1, A = 24, first shortened size"),
    (2, 2, 70, 0, "found",  "level 2, A = 70, last punctured size"),
    (4, 2, 71, 1, "found",  "level 2, A = 71, first shortened size"),
    (0, 1, 24, 0, "absent", "shortened code over the punctured A = 23 DCI"),
    (1, 1, 23, 0, "absent", "punctured code over the shortened A = 24 DCI"),
    (2, 2, 71, 0, "absent", "shortened code over the punctured A = 70 DCI"),
    (4, 2, 70, 1, "absent", "punctured code over the shortened A = 71 DCI"),
    (6, 1, 23, 0, "absent", "noise only, punctured"),
    (6, 2, 71, 2, "absent", "noise only, shortened"),
]

TWICE_TRANSMISSIONS = [
    (0, 2, "first", "c0", "clean"),
    (2, 4, "big",   "c1", "clean"),
]

TWICE_DESCRIPTORS = [
    (0, 2, "first", 0, "found",  "c0 in entries 0 and 3, entry 0 reported"),
    (0, 2, "first", 1, "found",  "same hypothesis, c0 in entry 10 of list 1"),
    (0, 2, "first", 2, "found",  "same hypothesis, c0 in entries 20 and 21"),
    (0, 2, "first", 3, "absent", "same hypothesis, c0 disabled in list 3"),
    (2, 4, "big",   0, "found",  "c1 in entry 6 behind disabled entry 5"),
    (2, 4, "big",   3, "absent", "list 3 does not hold c1"),
    (6, 2, "noise", 0, "absent", "noise only"),
]

OVERLAP_TRANSMISSIONS = [
    (0,  16, 100, "c0", "clean"),
    (16, 8,  60,  "c1", "clean"),
]

OVERLAP_DESCRIPTORS = [
    (0,  16, 100, 0, "found",  "level 16 holding its DCI"),
    (0,  8,  100, 0, "found",  "level 8 in the first half, both holding"),
    (8,  8,  100, 0, "absent", "level 8 in the second half, not holding"),
    (0,  8,  61,  0, "absent", "level 8 of another size, not holding"),
    (0,  16, 61,  0, "absent", "level 16 of that size, neither holding"),
    (16, 8,  60,  0, "found",  "level 8 holding its DCI"),
    (16, 16, 60,  0, "any",    "level 16 over the level-8 DCI of its size and noise"),
    (16, 16, 99,  1, "absent", "level 16 of another size, only the level 8 holding"),
    (24, 8,  60,  1, "absent", "level 8 over noise inside the level 16"),
    (8,  16, 100, 0, "absent", "level 16 across the level-16 and level-8 DCIs"),
]

# Eight level-4 DCIs of the largest payload fill the CORESET, as many
# N = 512, A = 140 decodes as can hold a DCI at once. The other 40 are the
# level-4, 8 and 16 candidates of that size whose decodes ran furthest in
# the reference model before the CRC stopped them (ties to the higher level).
TIMING_TRANSMISSIONS = [
    (4 * slot, 4, 140, name, "clean")
    for slot, name in enumerate(["c0", "c1", "c2", "c0", "c1", "c2", "c0", "c1"])
]

TIMING_OTHERS = [
    (1, 4), (2, 4), (3, 4), (6, 4), (9, 4), (10, 4), (11, 4), (13, 4),
    (14, 4), (17, 4), (19, 4), (25, 4),
    (0, 8), (1, 8), (2, 8), (3, 8), (4, 8), (6, 8), (8, 8), (9, 8),
    (10, 8), (11, 8), (12, 8), (13, 8), (16, 8), (17, 8), (18, 8), (19, 8),
    (20, 8),
    (0, 16), (1, 16), (3, 16), (4, 16), (5, 16), (6, 16), (7, 16), (8, 16),
    (12, 16), (14, 16), (16, 16),
]

TIMING_DESCRIPTORS = [
    (4 * slot, 4, 140, 0, "found", "level 4 DCI, full decode") for slot in range(8)
] + [
    (first, level, 140, 0, "absent", f"level {level} across the level-4 DCIs")
    for first, level in TIMING_OTHERS
]

# ----------------------------------------------------------------------------
# CORESET store layouts
# ----------------------------------------------------------------------------

# Every hypothesis has N = 512. The found ones carry clean DCIs, so their
# decodes run to the last leaf while the next hypothesis's rate recovery reads
# the store. The A = 140 decodes are the longest ones of the ports.
CONTENTION_AL16_TRANSMISSIONS = [
    (0,  16, 140,   "c0", STORE_REP_ES_N0_DB),
    (16, 16, "big", "c1", STORE_REP_ES_N0_DB),
]

CONTENTION_AL16_DESCRIPTORS = [
    (0,  8,  140,   0, "found",  "level 8 over the first half of a level-16 DCI, A = 140"),
    (16, 16, "big", 1, "found",  "level 16 behind it"),
    (0,  16, 140,   0, "found",  "level 16, A = 140, behind a level 16"),
    (16, 8,  "big", 0, "found",  "level 8 over the first half of the second DCI, E > N"),
    (8,  8,  140,   0, "absent", "level 8 over the second half, A = 140"),
    (16, 16, 140,   1, "absent", "level 16, A = 140, over the second DCI of another size"),
]

# Level-8 DCIs that repeat past N, each decoded right behind an A = 140
# hypothesis. They start 12 and 8 soft bits into a 16-soft-bit row.
CONTENTION_REP_TRANSMISSIONS = [
    (0,  4, 140,   "c0", "clean"),
    (5,  8, 140,   "c1", STORE_REP_ES_N0_DB),
    (13, 4, 140,   "c2", "clean"),
    (18, 8, "big", "si", STORE_REP_ES_N0_DB),
    (26, 4, 140,   "p",  "clean"),
]

CONTENTION_REP_DESCRIPTORS = [
    (0,  4, 140,   0, "found",  "level 4, A = 140, punctured"),
    (5,  8, 140,   1, "found",  "level 8, A = 140, E > N, behind it"),
    (13, 4, 140,   2, "found",  "level 4, A = 140, behind a level 8"),
    (18, 8, "big", 1, "found",  "level 8, E > N, behind it"),
    (26, 4, 140,   1, "found",  "level 4, A = 140, behind a level 8"),
    (5,  8, 140,   2, "absent", "member of hypothesis 1 whose list lacks c1"),
]

# One DCI ends at each stream length the bench cuts to: 27, 81, 189 and 405
# beats end in the middle of a row, 431 beats hold 31 whole CCEs. CCE 0
# shows a write that wraps past the last row.
EDGE_TRANSMISSIONS = [
    (0,  1,  20,      "c0", "clean"),
    (1,  1,  40,      "c1", "clean"),
    (2,  4,  140,     "c2", "clean"),
    (6,  8,  "big",   "si", STORE_REP_ES_N0_DB),
    (14, 16, "other", "c0", STORE_REP_ES_N0_DB),
    (30, 1,  60,      "p",  "clean"),
    (31, 1,  30,      "c1", "clean"),
]

EDGE_DESCRIPTORS = [
    (0,  1,  20,      0, "found",  "first CCE"),
    (1,  1,  40,      0, "found",  "last CCE of 27 beats, level 1 shortened"),
    (2,  4,  140,     2, "found",  "last CCEs of 81 beats"),
    (6,  8,  "big",   1, "found",  "last CCEs of 189 beats"),
    (14, 16, "other", 0, "found",  "last CCEs of 405 beats"),
    (30, 1,  60,      1, "found",  "last whole CCE of 431 beats"),
    (31, 1,  30,      1, "found",  "last CCE of 432 beats"),
    (0,  2,  40,      0, "absent", "level 2 across the first two DCIs"),
    (16, 16, "noise", 2, "absent", "level 16 up to the last CCE"),
]

# ----------------------------------------------------------------------------
# Job list
# ----------------------------------------------------------------------------

BLIND_JOBS = [
    ("blind_l1.job", 1, 101, BLIND_TRANSMISSIONS, BLIND_DESCRIPTORS),
    ("blind_lN.job", 8, 202, BLIND_TRANSMISSIONS, BLIND_DESCRIPTORS),
    ("blind_l4.job", 4, 303, LEVEL8_TRANSMISSIONS, LEVEL8_DESCRIPTORS),
    ("blind_l2.job", 2, 606, BLIND_TRANSMISSIONS, BLIND_DESCRIPTORS),
    ("blind_l3.job", 3, 707, LEVELS_TRANSMISSIONS, LEVELS_DESCRIPTORS),
]

# name, list size, seed, transmissions, descriptors, options
CORNER_JOBS = [
    ("corner_ties.job",       8, 811, TIES_TRANSMISSIONS, TIES_DESCRIPTORS,
     {"fills": TIES_FILLS, "cces": 24}),
    ("corner_crc_flag.job",   8, 822, CRC_TRANSMISSIONS, CRC_DESCRIPTORS,
     {"cces": 24}),
    ("corner_full_scale.job", 8, 833, FULL_TRANSMISSIONS, FULL_DESCRIPTORS,
     {"fills": FULL_FILLS}),
    ("corner_rep16.job",      6, 844, REP16_TRANSMISSIONS, REP16_DESCRIPTORS, {}),
    ("corner_switch.job",     8, 855, SWITCH_TRANSMISSIONS, SWITCH_DESCRIPTORS,
     {"cces": 8}),
    ("corner_rnti_twice.job", 5, 866, TWICE_TRANSMISSIONS, TWICE_DESCRIPTORS,
     {"rnti_layout": RNTI_TWICE_LAYOUT, "cces": 8}),
    ("corner_overlap.job",    8, 877, OVERLAP_TRANSMISSIONS, OVERLAP_DESCRIPTORS, {}),
    ("timing_worst.job",      8, 899, TIMING_TRANSMISSIONS, TIMING_DESCRIPTORS, {}),
    ("contention_al16.job",   8, 911, CONTENTION_AL16_TRANSMISSIONS,
     CONTENTION_AL16_DESCRIPTORS, {}),
    ("contention_rep.job",    8, 922, CONTENTION_REP_TRANSMISSIONS,
     CONTENTION_REP_DESCRIPTORS, {}),
    ("stream_edges.job",      8, 933, EDGE_TRANSMISSIONS, EDGE_DESCRIPTORS, {}),
]

# name, list size, seed, descriptor count
NOISE_JOBS = [
    ("corner_noise_l8.job", 8, 888, 48),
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
    rntis["c0_lsb"] = rntis["c0"] ^ 0x0001
    rntis["c0_msb"] = rntis["c0"] ^ 0x8000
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


def fill_llrs(pattern, count, rng):
    """Soft bits of a fill. half_zero keeps the noise and zeroes half of it."""
    if pattern == "zero":
        return np.zeros(count, dtype=int)
    if pattern == "plus":
        return np.full(count, hfs_nr.LLR_MAX, dtype=int)
    if pattern == "minus":
        return np.full(count, hfs_nr.LLR_MIN, dtype=int)
    if pattern == "full_noise":
        return np.where(rng.integers(0, 2, count) == 1, hfs_nr.LLR_MIN, hfs_nr.LLR_MAX)
    raise ValueError(f"unknown fill {pattern}")


def zero_half(values, rng):
    values = values.copy()
    values[rng.permutation(values.shape[0])[:values.shape[0] // 2]] = 0
    return values


def blind_job(name, list_size, seed, transmissions, descriptors, rnti_layout=RNTI_LAYOUT,
              fills=(), cces=hfs_nr.CORESET_CCES, budget=48):
    rng = np.random.default_rng(seed)
    rntis = draw_rntis(rng)
    sizes = draw_sizes(rng)

    def size_of(size):
        return sizes[size] if isinstance(size, str) else size

    # Noise everywhere, then the DCIs, then the fills
    soft_bits = cces * hfs_nr.CCE_SOFT_BITS
    llr = hfs_nr.quantise(hfs_nr.noise_llr(soft_bits, NOISE_ES_N0_DB, rng))
    sent = {}
    for first_cce, level, size, rnti_name, channel, *shape in transmissions:
        A = size_of(size)
        E = level * hfs_nr.CCE_SOFT_BITS
        payload = rng.integers(0, 2, A)
        coded = hfs_nr.dci_encode(payload, rntis[rnti_name], E)
        es_n0_db = CHANNELS[channel] if isinstance(channel, str) else channel
        start = first_cce * hfs_nr.CCE_SOFT_BITS
        llr[start:start + E] = hfs_nr.quantise(hfs_nr.qpsk_llr(coded, es_n0_db, rng))
        if shape == ["half_zero"]:
            llr[start:start + E] = zero_half(llr[start:start + E], rng)
        sent[first_cce] = (rntis[rnti_name], payload)
    for first_cce, count, pattern in fills:
        start = first_cce * hfs_nr.CCE_SOFT_BITS
        stop = start + count * hfs_nr.CCE_SOFT_BITS
        if pattern == "half_zero":
            llr[start:stop] = zero_half(llr[start:stop], rng)
        else:
            llr[start:stop] = fill_llrs(pattern, stop - start, rng)

    # Descriptors and truth
    comments = [f"{name} : generated by dv/scripts/gen_cases.py (seed {seed})"]
    desc = []
    truth = []
    for index, (first_cce, level, size, rnti_list, claim, note) in enumerate(descriptors):
        A = size_of(size)
        assert first_cce + level <= cces, f"{name} desc {index} beyond the CORESET"
        assert A + hfs_nr.CRC_LENGTH <= level * hfs_nr.CCE_SOFT_BITS, f"{name} desc {index}"
        desc.append((first_cce, level, A, rnti_list))
        comments.append(f"desc {index}: {note}")
        if claim == "found":
            rnti, payload = sent[first_cce]
            assert payload.shape[0] == A, f"{name} desc {index}"
            truth.append((index, "found", rnti, payload))
        else:
            truth.append((index, claim))

    table = [(entry, rntis[rnti_name], enable)
             for entry, rnti_name, enable in rnti_layout]
    return {
        "comments":  comments,
        "mode":      "pdcch",
        "list_size": list_size,
        "budget":    budget,
        "rnti":      table,
        "desc":      desc,
        "truth":     truth,
        "llr":       llr,
    }


def noise_job(name, list_size, seed, count):
    """Noise-only CORESET, every RNTI entry enabled, distinct hypotheses."""
    rng = np.random.default_rng(seed)
    values = rng.choice(np.arange(1, C_RNTI_MAX + 1), size=32, replace=False)
    table = [(entry, int(value), 1) for entry, value in enumerate(values)]
    llr = hfs_nr.quantise(hfs_nr.noise_llr(hfs_nr.CORESET_CCES * hfs_nr.CCE_SOFT_BITS,
                                           NOISE_ES_N0_DB, rng))
    keys = set()
    desc = []
    while len(desc) < count:
        level = int(rng.choice(hfs_nr.AGG_LEVELS))
        first_cce = int(rng.integers(0, hfs_nr.CORESET_CCES - level + 1))
        largest = min(hfs_nr.PAYLOAD_MAX, level * hfs_nr.CCE_SOFT_BITS - hfs_nr.CRC_LENGTH)
        A = int(rng.integers(hfs_nr.PAYLOAD_MIN, largest + 1))
        if (first_cce, level, A) in keys:
            continue
        keys.add((first_cce, level, A))
        desc.append((first_cce, level, A, int(rng.integers(0, 4))))
    return {
        "comments":  [f"{name} : generated by dv/scripts/gen_cases.py (seed {seed})",
                      f"noise only at {NOISE_ES_N0_DB:g} dB, {count} distinct hypotheses, "
                      "all 32 RNTI entries enabled"],
        "mode":      "pdcch",
        "list_size": list_size,
        "budget":    48,
        "rnti":      table,
        "desc":      desc,
        "truth":     [(index, "absent") for index in range(count)],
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


def all_jobs():
    """Every committed job as (file name, job dictionary)."""
    jobs = [(name, blind_job(name, *rest)) for name, *rest in BLIND_JOBS]
    jobs += [(name, blind_job(name, *rest, **options))
             for name, *rest, options in CORNER_JOBS]
    jobs += [(name, noise_job(name, *rest)) for name, *rest in NOISE_JOBS]
    jobs += [(name, pbch_job(name, *rest)) for name, *rest in PBCH_JOBS]
    return jobs


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    folder = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else OUTPUT_FOLDER
    folder.mkdir(parents=True, exist_ok=True)
    for name, job in all_jobs():
        text = hfs_nr.format_job(job)
        (folder / name).write_text(text, encoding="ascii")
        print(f"{folder / name}: {len(job.get('desc', []))} descriptors, "
              f"{len(job['llr'])} LLRs, {len(text)} bytes")


if __name__ == "__main__":
    main()
