#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# hfs_nr.py : NR polar stimulus pieces on top of py3gpp
# ----------------------------------------------------------------------------

import math

import numpy as np
from py3gpp import nrBCH, nrCRCEncode, nrPolarEncode, nrRateMatchPolar
from py3gpp.helper import (frozen_pos_table, generate_5g_ranking,
                           polar_precode_interleave)
from py3gpp.nrPolarDecode import Polar_SC_decoder
from py3gpp.nrRateMatchPolar import subblock_interleaving

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

N_MAX_LOG        = 9
N_MIN_LOG        = 5
CRC_LENGTH       = 24
CCE_SOFT_BITS    = 108
CORESET_CCES     = 32
PAYLOAD_MIN      = 12
PAYLOAD_MAX      = 140
AGG_LEVELS       = (1, 2, 4, 8, 16)
PBCH_A           = 32
PBCH_E           = 864
PBCH_SSB_BLOCKS  = 8

# Quantiser steps per natural LLR unit, chosen for the link-level grid of
# -6 to +1.5 dB. Candidates at high SNR saturate, which is intended.
LLR_SCALE        = 4
LLR_MIN          = -32
LLR_MAX          = 31

# Shortened positions are known zeros. The float decoder gets a large finite
# LLR there, because an infinite one turns g() into inf - inf.
SHORTENED_LLR    = 1.0e4


# ----------------------------------------------------------------------------
# Code construction
# ----------------------------------------------------------------------------

def ceil_log2(value):
    return (int(value) - 1).bit_length()


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def mother_code_log2(K, E, n_max=N_MAX_LOG):
    """log2 N from TS 38.212 section 5.3.1 with R_min = 1/8, in integer form."""
    length_log = ceil_log2(E)
    if 8 * E <= 9 * 2 ** (length_log - 1) and 16 * K < 9 * E:
        n1 = length_log - 1
    else:
        n1 = length_log
    n2 = ceil_log2(8 * K)
    return max(min(n1, n2, n_max), N_MIN_LOG)


def rate_matching_mode(K, E, N):
    """TS 38.212 section 5.4.1.1 bit selection."""
    if E >= N:
        return "repetition"
    if 16 * K <= 7 * E:
        return "puncturing"
    return "shortening"


def subblock_pattern(N):
    """J(m) of TS 38.212 section 5.4.1.1, from py3gpp's sub-block interleaver."""
    return subblock_interleaving(np.arange(N))


def reliability_order(N):
    """Positions below N in ascending reliability, TS 38.212 Table 5.3.1.2-1.

    py3gpp keeps the 1024-entry sequence under the name frozen_pos_table.
    """
    return frozen_pos_table[frozen_pos_table < N]


def excluded_positions(K, E, N):
    """Rate-matching exclusions of TS 38.212 section 5.3.1.2."""
    pattern = subblock_pattern(N)
    mode = rate_matching_mode(K, E, N)
    excluded = set()
    if mode == "puncturing":
        excluded.update(int(p) for p in pattern[:N - E])
        if 4 * E >= 3 * N:
            low_range = ceil_div(3 * N - 2 * E, 4)
        else:
            low_range = ceil_div(9 * N - 4 * E, 16)
        excluded.update(range(low_range))
    elif mode == "shortening":
        excluded.update(int(p) for p in pattern[E:])
    return excluded


def information_positions(K, E, N):
    """The K most reliable positions left after the exclusions, ascending."""
    excluded = excluded_positions(K, E, N)
    eligible = [int(p) for p in reliability_order(N) if int(p) not in excluded]
    assert len(eligible) >= K, f"K = {K} does not fit E = {E}, N = {N}"
    positions = np.array(sorted(eligible[len(eligible) - K:]), dtype=int)

    # Without exclusions the set must be py3gpp's own
    if not excluded:
        _, reference = generate_5g_ranking(int(K), int(N))
        assert np.array_equal(positions, reference)
    return positions


def crc_interleaver(K):
    """Pi of TS 38.212 section 5.3.1.1 with I_IL = 1 (py3gpp)."""
    return polar_precode_interleave(int(K))


# ----------------------------------------------------------------------------
# Encoding
# ----------------------------------------------------------------------------

def polar_transform(u):
    """d = u G_N, G_N the Kronecker power of [[1, 0], [1, 1]], natural order."""
    d = np.array(u, dtype=int) & 1
    size = d.shape[0]
    half = 1
    while half < size:
        blocks = d.reshape(-1, 2, half)
        blocks[:, 0, :] ^= blocks[:, 1, :]
        half *= 2
    return d


def attach_dci_crc(payload, rnti):
    """TS 38.212 section 7.3.2: CRC over 24 ones and the payload, RNTI mask.

    nrCRCEncode XORs its mask onto the whole CRC register and appends the CRC
    most significant bit first, so the 16-bit RNTI lands on the last 16 parity
    bits with its most significant bit first.
    """
    prefixed = np.concatenate([np.ones(CRC_LENGTH, dtype=int), payload])
    block = nrCRCEncode(prefixed, "24C", int(rnti))[:, 0]
    return block[CRC_LENGTH:].astype(int)


def crc_passes(block, A, rnti):
    """True when the last 24 bits of block are the masked DCI CRC of its first A."""
    return bool(np.array_equal(attach_dci_crc(block[:A], rnti), block))


def polar_encode(block, E, N):
    """Distributed-CRC interleaving and polar encoding of the K-bit block."""
    K = block.shape[0]
    u = np.zeros(N, dtype=int)
    u[information_positions(K, E, N)] = block[crc_interleaver(K)]
    return polar_transform(u)


def rate_match(d, K, E):
    """Sub-block interleaving and bit selection, TS 38.212 section 5.4.1.1."""
    N = d.shape[0]
    y = d[subblock_pattern(N)]
    mode = rate_matching_mode(K, E, N)
    if mode == "repetition":
        return y[np.arange(E) % N]
    if mode == "puncturing":
        return y[N - E:]
    return y[:E]


def dci_encode(payload, rnti, E):
    """Payload a_0 .. a_{A-1} to E rate-matched bits (no channel interleaver)."""
    payload = np.asarray(payload, dtype=int)
    block = attach_dci_crc(payload, rnti)
    K = block.shape[0]
    n = mother_code_log2(K, E)
    N = 2 ** n
    coded = rate_match(polar_encode(block, E, N), K, E)

    # py3gpp covers repetition end to end
    if E >= N:
        reference = nrRateMatchPolar(nrPolarEncode(block, E, nmax=n, iil=True), K, E)
        assert np.array_equal(coded, reference), f"repetition mismatch K={K} E={E}"
    return coded


def pbch_encode(mib, sfn, half_frame, cell_id):
    """nrBCH codeword and the 32 bits ahead of its CRC.

    nrBCH keeps its CRC-attached block internal, so the 32 bits are recovered
    from its output: undo the sub-block interleaver on the first N bits, apply
    G_N again (it is its own inverse), read the information positions and undo
    the CRC interleaver. The result is confirmed with nrCRCEncode and by
    re-encoding with nrPolarEncode and nrRateMatchPolar.
    """
    K = PBCH_A + CRC_LENGTH
    N = 2 ** N_MAX_LOG
    coded = nrBCH(np.asarray(mib, dtype=int), sfn, half_frame, PBCH_SSB_BLOCKS, 0,
                  cell_id).astype(int)

    d = np.zeros(N, dtype=int)
    d[subblock_pattern(N)] = coded[:N]
    u = polar_transform(d)
    frozen, info = generate_5g_ranking(K, N)
    assert not u[frozen].any()
    block = np.zeros(K, dtype=int)
    block[crc_interleaver(K)] = u[info]

    assert np.array_equal(nrCRCEncode(block[:PBCH_A], "24C")[:, 0], block)
    again = nrRateMatchPolar(nrPolarEncode(block, PBCH_E, nmax=N_MAX_LOG, iil=True),
                             K, PBCH_E)
    assert np.array_equal(again, coded)
    return coded, block[:PBCH_A]


# ----------------------------------------------------------------------------
# Rate recovery and float SC decode
# ----------------------------------------------------------------------------

def rate_recover(llr, K, N):
    """E soft bits to N channel LLRs in codeword order, inverse of rate_match."""
    llr = np.asarray(llr, dtype=float)
    E = llr.shape[0]
    mode = rate_matching_mode(K, E, N)
    y = np.zeros(N)
    if mode == "repetition":
        np.add.at(y, np.arange(E) % N, llr)
    elif mode == "puncturing":
        y[N - E:] = llr
    else:
        y[:E] = llr
        y[E:] = SHORTENED_LLR
    channel = np.zeros(N)
    channel[subblock_pattern(N)] = y
    return channel


def sc_decode(llr, K):
    """py3gpp's min-sum SC decoder on the own frozen set, any N.

    Returns the K-bit block c_0 .. c_{K-1} with the CRC interleaving undone.
    """
    E = len(llr)
    N = 2 ** mother_code_log2(K, E)
    info = information_positions(K, E, N)
    frozen = np.setdiff1d(np.arange(N), info)
    decided = Polar_SC_decoder(N, frozen, rate_recover(llr, K, N))[info]
    block = np.zeros(K, dtype=int)
    block[crc_interleaver(K)] = decided
    return block


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------

def noise_density(es_n0_db):
    return 10.0 ** (-es_n0_db / 10.0)


def qpsk_llr(bits, es_n0_db, rng):
    """QPSK of TS 38.211 section 5.1.3 over AWGN, exact LLRs, positive for 0."""
    bits = np.asarray(bits, dtype=int)
    assert bits.shape[0] % 2 == 0
    n0 = noise_density(es_n0_db)
    symbols = ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / math.sqrt(2.0)
    noise = math.sqrt(n0 / 2.0) * (rng.standard_normal(symbols.shape[0])
                                   + 1j * rng.standard_normal(symbols.shape[0]))
    received = symbols + noise
    llr = np.empty(bits.shape[0])
    llr[0::2] = 2.0 * math.sqrt(2.0) * received.real / n0
    llr[1::2] = 2.0 * math.sqrt(2.0) * received.imag / n0
    return llr


def noise_llr(count, es_n0_db, rng):
    """LLRs of an empty resource: the same demapper fed with noise alone."""
    n0 = noise_density(es_n0_db)
    return 2.0 * math.sqrt(2.0) * math.sqrt(n0 / 2.0) * rng.standard_normal(count) / n0


def quantise(llr):
    """Round half up at LLR_SCALE steps, then clip to 6-bit two's complement."""
    steps = np.floor(np.asarray(llr) * LLR_SCALE + 0.5)
    return np.clip(steps, LLR_MIN, LLR_MAX).astype(int)


# ----------------------------------------------------------------------------
# Job files
# ----------------------------------------------------------------------------

def bit_string(bits):
    return "".join(str(int(b)) for b in bits)


def format_job(job):
    """Text of a job dictionary in the project's job-file format."""
    lines = [f"# {line}" for line in job.get("comments", [])]
    lines.append(f"mode {job['mode']}")
    lines.append(f"list_size {job['list_size']}")
    lines.append(f"budget {job['budget']}")
    for entry, value, enable in job.get("rnti", []):
        lines.append(f"rnti {entry} {value:04x} {enable}")
    for first_cce, level, size, rnti_list in job.get("desc", []):
        lines.append(f"desc {first_cce} {level} {size} {rnti_list}")
    for truth in job["truth"]:
        if truth[1] == "found":
            lines.append(f"truth {truth[0]} found {truth[2]:04x} {bit_string(truth[3])}")
        else:
            lines.append(f"truth {truth[0]} {truth[1]}")
    llr = job["llr"]
    lines.append(f"llr {len(llr)}")
    for start in range(0, len(llr), 16):
        lines.append(" ".join(str(int(v)) for v in llr[start:start + 16]))
    return "\n".join(lines) + "\n"


def read_job(path):
    """Parse a job file into a dictionary of the format_job shape."""
    job = {"rnti": [], "desc": [], "truth": [], "llr": []}
    remaining = 0
    with open(path, encoding="ascii") as handle:
        for line_number, line in enumerate(handle, 1):
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            if remaining:
                values = [int(t) for t in tokens]
                job["llr"].extend(values)
                remaining -= len(values)
                if remaining < 0:
                    raise ValueError(f"{path}:{line_number}: too many LLRs")
                continue
            key = tokens[0]
            if key == "mode":
                job["mode"] = tokens[1]
            elif key in ("list_size", "budget"):
                job[key] = int(tokens[1])
            elif key == "rnti":
                job["rnti"].append((int(tokens[1]), int(tokens[2], 16), int(tokens[3])))
            elif key == "desc":
                job["desc"].append(tuple(int(t) for t in tokens[1:5]))
            elif key == "truth":
                index = int(tokens[1])
                if tokens[2] == "found":
                    bits = np.array([int(c) for c in tokens[4]], dtype=int)
                    job["truth"].append((index, "found", int(tokens[3], 16), bits))
                else:
                    job["truth"].append((index, tokens[2]))
            elif key == "llr":
                remaining = int(tokens[1])
                job["llr_count"] = remaining
            else:
                raise ValueError(f"{path}:{line_number}: unknown item {key}")
    if remaining:
        raise ValueError(f"{path}: {remaining} LLRs missing")
    job["llr"] = np.array(job["llr"], dtype=int)
    return job


def rnti_table(job):
    """Entry number to (value, enable), with the defaults of missing lines."""
    table = {entry: (0, 0) for entry in range(32)}
    for entry, value, enable in job["rnti"]:
        table[entry] = (value, enable)
    return table
