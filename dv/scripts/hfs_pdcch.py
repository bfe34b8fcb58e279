#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# hfs_pdcch.py : PDCCH transmitter, DMRS and channel
# ----------------------------------------------------------------------------

import dataclasses
import math

import numpy as np
from py3gpp import nrPRBS, nrSymbolModulate

import hfs_nr

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

RB_SUBCARRIERS    = 12
GROUP_RBS         = 6
MAP_GROUPS        = 45
CCE_REGS          = 6
REG_DATA_RES      = 9
DMRS_SUBCARRIERS  = (1, 5, 9)
DATA_SUBCARRIERS  = (0, 2, 3, 4, 6, 7, 8, 10, 11)
MAX_CCES          = 32
MAX_ANTENNAS      = 4
MAX_SHIFT         = 1007
WINDOWS           = (1, 3, 5)

# Three-tap Rayleigh profile, delays in samples of a 4096-point FFT at 30 kHz
FFT_SIZE          = 4096
TAP_DELAYS        = (0, 1, 2)
TAP_POWERS_DB     = (0.0, -3.0, -6.0)

# Pilot REs are scaled to this RMS per part before rounding to 16 bits
INPUT_RMS         = 3000.0
INPUT_MAX         = 32767


# ----------------------------------------------------------------------------
# CORESET
# ----------------------------------------------------------------------------

@dataclasses.dataclass(frozen=True)
class Coreset:
    group_map: int
    duration: int
    first_symbol: int = 0
    extended_cp: int = 0
    interleaved: int = 0
    bundle_size: int = 6
    interleaver_size: int = 2
    precoder_all: int = 0
    antennas: int = 1
    crb_offset: int = 0
    slot: int = 0
    dmrs_id: int = 0
    shift: int = 0
    window: int = 1
    llr_scale: int = 16
    fallback: int = 0

    @property
    def groups(self):
        return [g for g in range(MAP_GROUPS) if self.group_map >> g & 1]

    @property
    def n_rb(self):
        return GROUP_RBS * len(self.groups)

    @property
    def n_reg(self):
        return self.n_rb * self.duration

    @property
    def n_cce(self):
        return self.n_reg // CCE_REGS

    @property
    def n_bundles(self):
        return self.n_reg // self.bundle_size

    @property
    def beats(self):
        return self.n_rb * self.duration * self.antennas * RB_SUBCARRIERS // 2

    @property
    def slot_symbols(self):
        return 12 if self.extended_cp else 14

    @property
    def crbs(self):
        """CRB index of every CORESET RB, in CORESET order."""
        return np.array([self.crb_offset + GROUP_RBS * g + j
                         for g in self.groups for j in range(GROUP_RBS)], dtype=int)

    def problems(self):
        """Reasons the block would refuse the configuration at START."""
        found = []
        if not self.groups or self.n_cce > MAX_CCES:
            found.append("group count")
        if self.duration not in (1, 2, 3):
            found.append("duration")
        if self.first_symbol + self.duration > self.slot_symbols:
            found.append("symbols past the slot")
        if not 1 <= self.antennas <= MAX_ANTENNAS:
            found.append("antennas")
        if self.window not in WINDOWS:
            found.append("window")
        if not self.interleaved and self.bundle_size != 6:
            found.append("bundle size")
        if self.interleaved:
            allowed = (3, 6) if self.duration == 3 else (2, 6)
            if self.bundle_size not in allowed:
                found.append("bundle size")
            if self.interleaver_size not in (2, 3, 6):
                found.append("interleaver size")
            elif self.n_reg % (self.bundle_size * self.interleaver_size):
                found.append("REG count")
            if self.shift > MAX_SHIFT:
                found.append("shift")
        return found

    def config_line(self):
        return (f"config map=0x{self.group_map:012x} duration={self.duration}"
                f" first_symbol={self.first_symbol} extended_cp={self.extended_cp}"
                f" interleaved={self.interleaved} bundle_size={self.bundle_size}"
                f" interleaver_size={self.interleaver_size}"
                f" precoder_all={self.precoder_all} antennas={self.antennas}"
                f" crb_offset={self.crb_offset} slot={self.slot} dmrs_id={self.dmrs_id}"
                f" shift={self.shift} window={self.window} llr_scale={self.llr_scale}"
                f" fallback={self.fallback}")


def map_of(groups):
    value = 0
    for g in groups:
        value |= 1 << g
    return value


# ----------------------------------------------------------------------------
# CCE-to-REG mapping, TS 38.211 section 7.3.2.2
# ----------------------------------------------------------------------------

def interleaver(coreset):
    """f(x) for every bundle position x."""
    count = coreset.n_bundles
    if not coreset.interleaved:
        return np.arange(count)
    size = coreset.interleaver_size
    columns = count // size
    f = np.empty(count, dtype=int)
    for c in range(columns):
        for r in range(size):
            f[c * size + r] = (r * columns + c + coreset.shift) % count
    return f


def cce_regs(coreset, cce):
    """REG indices of one CCE, bundle by bundle."""
    f = interleaver(coreset)
    per_cce = CCE_REGS // coreset.bundle_size
    regs = []
    for i in range(per_cce):
        bundle = f[cce * per_cce + i]
        regs.extend(range(bundle * coreset.bundle_size, (bundle + 1) * coreset.bundle_size))
    return regs


def candidate_res(coreset, first_cce, level):
    """(RB, symbol, subcarrier) of the candidate's data REs in mapping order.

    TS 38.211 section 7.3.2.5 maps the PDCCH symbols in increasing k first and
    l second. CORESET RBs are numbered in increasing frequency, so (l, RB,
    subcarrier) sorts the REs exactly as (l, k).
    """
    res = []
    for cce in range(first_cce, first_cce + level):
        for reg in cce_regs(coreset, cce):
            rb, symbol = divmod(reg, coreset.duration)
            res.extend((rb, symbol, k) for k in DATA_SUBCARRIERS)
    res.sort(key=lambda re: (re[1], re[0], re[2]))
    return np.array(res, dtype=int)


# ----------------------------------------------------------------------------
# PDCCH, TS 38.211 sections 7.3.2.3 and 7.3.2.4
# ----------------------------------------------------------------------------

def scrambling_init(n_rnti, n_id):
    return (n_rnti * 2 ** 16 + n_id) % 2 ** 31


def scrambling_bits(length, n_rnti, n_id):
    return nrPRBS(scrambling_init(n_rnti, n_id), length).astype(int)


def pdcch_symbols(payload, crc_rnti, level, n_rnti, n_id):
    """QPSK symbols of one DCI on a candidate of the given level."""
    length = level * hfs_nr.CCE_SOFT_BITS
    coded = hfs_nr.dci_encode(payload, crc_rnti, length)
    scrambled = coded ^ scrambling_bits(length, n_rnti, n_id)
    return nrSymbolModulate(scrambled, "QPSK")


# ----------------------------------------------------------------------------
# PDCCH DMRS, TS 38.211 section 7.4.1.3
# ----------------------------------------------------------------------------

def dmrs_init(coreset, symbol):
    """c_init of CORESET symbol l."""
    slot_symbol = coreset.first_symbol + symbol
    n_id = coreset.dmrs_id
    value = 2 ** 17 * (coreset.slot_symbols * coreset.slot + slot_symbol + 1) * (2 * n_id + 1)
    return (value + 2 * n_id) % 2 ** 31


def dmrs_pilots(coreset, symbol):
    """Pilot symbols of CORESET symbol l, shape (N_RB, 3)."""
    crbs = coreset.crbs
    bits = nrPRBS(dmrs_init(coreset, symbol), 6 * int(crbs.max()) + 6).astype(int)
    m = 3 * crbs[:, None] + np.arange(3)[None, :]
    return ((1 - 2 * bits[2 * m]) + 1j * (1 - 2 * bits[2 * m + 1])) / math.sqrt(2.0)


# ----------------------------------------------------------------------------
# Resource grid
# ----------------------------------------------------------------------------

def transmit_grid(coreset, transmissions):
    """CORESET grid (RB, symbol, subcarrier) with DMRS everywhere and the PDCCHs.

    transmissions holds (first_cce, level, symbols). Data REs of unused CCEs
    stay empty.
    """
    grid = np.zeros((coreset.n_rb, coreset.duration, RB_SUBCARRIERS), dtype=complex)
    for symbol in range(coreset.duration):
        grid[:, symbol, list(DMRS_SUBCARRIERS)] = dmrs_pilots(coreset, symbol)

    used = np.zeros(coreset.n_cce, dtype=bool)
    for first_cce, level, symbols in transmissions:
        assert not used[first_cce:first_cce + level].any(), "candidates overlap"
        used[first_cce:first_cce + level] = True
        res = candidate_res(coreset, first_cce, level)
        grid[res[:, 0], res[:, 1], res[:, 2]] = symbols
    return grid


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------

def flat_response(coreset):
    return np.ones((coreset.antennas, coreset.n_rb, RB_SUBCARRIERS), dtype=complex)


def rayleigh_response(coreset, rng):
    """Frequency response per antenna, constant over the CORESET symbols."""
    powers = 10.0 ** (np.array(TAP_POWERS_DB) / 10.0)
    powers /= powers.sum()
    taps = (rng.standard_normal((coreset.antennas, len(TAP_DELAYS)))
            + 1j * rng.standard_normal((coreset.antennas, len(TAP_DELAYS))))
    taps *= np.sqrt(powers / 2.0)
    subcarrier = (RB_SUBCARRIERS * coreset.crbs[:, None]
                  + np.arange(RB_SUBCARRIERS)[None, :])
    phase = np.exp(-2j * math.pi * np.multiply.outer(TAP_DELAYS, subcarrier) / FFT_SIZE)
    return np.tensordot(taps, phase, axes=1)


def receive(grid, response, n0, rng):
    """Received REs in input order (RB, symbol, antenna, subcarrier)."""
    received = grid[:, :, None, :] * response.transpose(1, 0, 2)[:, None, :, :]
    noise = (rng.standard_normal(received.shape)
             + 1j * rng.standard_normal(received.shape)) * math.sqrt(n0 / 2.0)
    return received + noise


# ----------------------------------------------------------------------------
# Input stream
# ----------------------------------------------------------------------------

def input_scale(received):
    """Factor that brings the pilot REs to INPUT_RMS per part."""
    pilots = received[..., list(DMRS_SUBCARRIERS)]
    return INPUT_RMS / math.sqrt(np.mean(np.abs(pilots) ** 2) / 2.0)


def quantise_input(received, scale):
    parts = np.stack([received.real, received.imag]) * scale
    return np.clip(np.rint(parts), -INPUT_MAX, INPUT_MAX).astype(int)


def pack_beats(parts):
    """Two REs a beat, I in the low half of each RE, RE 0 in bits 31:0."""
    in_phase = parts[0].reshape(-1) & 0xFFFF
    quadrature = parts[1].reshape(-1) & 0xFFFF
    words = in_phase | quadrature << 16
    return [int(words[2 * b]) | int(words[2 * b + 1]) << 32 for b in range(len(words) // 2)]

