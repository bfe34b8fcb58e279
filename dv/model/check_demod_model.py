#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_demod_model.py : demodulator model against py3gpp and a Python twin
# ----------------------------------------------------------------------------
"""Usage: python3 dv/model/check_demod_model.py [--cli BIN] [--lib SO]"""

import argparse
import ctypes
import math
import pathlib
import random
import subprocess
import sys
import traceback

import numpy as np
from py3gpp import nrPRBS

ROOT = pathlib.Path(__file__).resolve().parents[2]

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

LEVELS          = (1, 2, 4, 8, 16)
CCE_LLRS        = 108
LLR_MAX         = 31
MANT_MAX        = 63
Z_SHIFT         = 12
FALLBACK_Q      = 2048
PILOT_SC        = (1, 5, 9)
DATA_SC         = (0, 2, 3, 4, 6, 7, 8, 10, 11)
RECIPROCAL      = {1: 65536, 2: 32768, 3: 21845, 4: 16384, 5: 13107, 6: 10923,
                   8: 8192, 9: 7282, 10: 6554, 12: 5461, 15: 4369}
DOF_WEIGHT      = {1: 0, 2: 2048, 3: 2731, 4: 3072, 5: 3277, 6: 3413,
                   8: 3584, 9: 3641, 10: 3686, 12: 3755, 15: 3823}
NO_NOISE        = 10000
REFUSED_EXIT    = 3


# ----------------------------------------------------------------------------
# Tally
# ----------------------------------------------------------------------------

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def record(self, ok, name, detail=""):
        print(("PASS " if ok else "FAIL ") + name + (f": {detail}" if detail else ""), flush=True)
        if ok:
            self.passed += 1
        else:
            self.failed += 1

    def guarded(self, name, check):
        """check() returns (ok, detail); an exception counts as a failure."""
        try:
            ok, detail = check()
        except Exception as error:  # a crash is a failed check
            traceback.print_exc()
            ok, detail = False, f"raised {type(error).__name__}: {error}"
        self.record(ok, name, detail)


# ----------------------------------------------------------------------------
# Model library
# ----------------------------------------------------------------------------

def load_model(path):
    lib = ctypes.CDLL(str(path))
    c_int, c_ll, c_double = ctypes.c_int, ctypes.c_longlong, ctypes.c_double
    p_int, p_ll = ctypes.POINTER(c_int), ctypes.POINTER(c_ll)
    signatures = {
        "hfs_demod_configure": (c_int, [c_int] * 7),
        "hfs_demod_beats": (c_int, []),
        "hfs_demod_cce_count": (c_int, []),
        "hfs_demod_put_beat": (None, [c_ll]),
        "hfs_demod_finish": (c_int, []),
        "hfs_demod_measurements": (None, [p_ll, p_int, p_ll, p_int, p_int, p_int]),
        "hfs_demod_image": (c_int, [c_int, c_int, c_int]),
        "hfs_demod_image_beat": (c_ll, [c_int]),
        "hfs_demod_image_llr": (c_int, [c_int]),
        "hfs_demod_make_load": (None, [c_int] * 4),
        "hfs_demod_stim_count": (c_int, []),
        "hfs_demod_stim_beat": (c_ll, [c_int]),
        "hfs_demod_illegal": (c_int, []),
        "hfs_demod_owner": (c_int, [c_int]),
        "hfs_demod_exponent": (c_int, [c_int]),
        "hfs_demod_mantissa": (c_int, [c_int] * 3),
        "hfs_demod_pilot_sign": (c_int, [c_int] * 4),
        "hfs_demod_ls": (None, [c_int] * 4 + [p_int, p_int]),
        "hfs_demod_hest": (None, [c_int] * 3 + [p_int, p_int]),
        "hfs_demod_chan": (None, [c_int] * 3 + [p_int, p_int]),
        "hfs_demod_z": (None, [c_int] * 2 + [p_ll, p_ll]),
        "hfs_demod_candidate_re": (None, [c_int] * 3 + [p_int, p_int]),
        "hfs_demod_scramble_bit": (c_int, [c_int] * 3),
        "hfs_demod_gain_of": (c_int, [c_ll, c_ll, p_int, p_int]),
        "hfs_demod_run_stimulus": (c_int, []),
        "hfs_demod_float": (c_int, [c_int]),
        "hfs_demod_float_sigma2": (c_double, []),
        "hfs_demod_image_float": (c_int, [c_int] * 4),
        "hfs_demod_image_float_llr": (c_double, [c_int]),
    }
    for name, (restype, argtypes) in signatures.items():
        function = getattr(lib, name)
        function.restype = restype
        function.argtypes = argtypes
    return lib


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >= 1 << 31 else value


def signed64(value):
    value &= (1 << 64) - 1
    return value - (1 << 64) if value >= 1 << 63 else value


class Model:
    def __init__(self, lib):
        self.lib = lib

    def configure(self, regs):
        return self.lib.hfs_demod_configure(*[signed32(r) for r in regs])

    def run(self, beats):
        for beat in beats:
            self.lib.hfs_demod_put_beat(signed64(beat))
        return self.lib.hfs_demod_finish()

    def stimulus(self, seed, snr, channel, amplitude):
        self.lib.hfs_demod_make_load(seed, snr, channel, amplitude)
        count = self.lib.hfs_demod_stim_count()
        return [self.lib.hfs_demod_stim_beat(i) & ((1 << 64) - 1) for i in range(count)]

    def measurements(self):
        energy, power = ctypes.c_longlong(), ctypes.c_longlong()
        weight, pilots, gain, shift = (ctypes.c_int() for _ in range(4))
        self.lib.hfs_demod_measurements(ctypes.byref(energy), ctypes.byref(weight),
                                        ctypes.byref(power), ctypes.byref(pilots),
                                        ctypes.byref(gain), ctypes.byref(shift))
        return {"energy": energy.value, "weight": weight.value, "power": power.value,
                "pilots": pilots.value, "gain": gain.value, "shift": shift.value}

    def pair(self, function, *args):
        first, second = ctypes.c_int(), ctypes.c_int()
        function(*args, ctypes.byref(first), ctypes.byref(second))
        return first.value, second.value

    def z(self, reg, index):
        first, second = ctypes.c_longlong(), ctypes.c_longlong()
        self.lib.hfs_demod_z(reg, index, ctypes.byref(first), ctypes.byref(second))
        return first.value, second.value

    def image(self, level, rnti, n_id):
        count = self.lib.hfs_demod_image(level, rnti, n_id)
        if count < 0:
            return None
        return [self.lib.hfs_demod_image_beat(i) & ((1 << 64) - 1) for i in range(count)]

    def gain_of(self, energy, numerator):
        gain, shift = ctypes.c_int(), ctypes.c_int()
        flag = self.lib.hfs_demod_gain_of(energy, numerator, ctypes.byref(gain),
                                          ctypes.byref(shift))
        return gain.value, shift.value, flag


# ----------------------------------------------------------------------------
# Configuration, written from the specification
# ----------------------------------------------------------------------------

def make_regs(groups, duration=1, first_symbol=0, extended_cp=0, interleaved=0, bundle=6,
              interleaver=2, precoder_all=0, antennas=1, crb_offset=0, slot=0, dmrs_id=0,
              shift=0, window=3, llr_scale=16, fallback=0):
    coreset = (duration | first_symbol << 4 | extended_cp << 8 | interleaved << 12 |
               bundle << 16 | interleaver << 20 | precoder_all << 24 | antennas << 28)
    return [groups & 0xFFFFFFFF, groups >> 32, coreset, crb_offset | slot << 16,
            dmrs_id | shift << 16, window | llr_scale << 8, fallback]


class Config:
    def __init__(self, regs):
        self.groups = (regs[0] & 0xFFFFFFFF) | ((regs[1] & 0x1FFF) << 32)
        coreset = regs[2]
        self.duration = coreset & 3
        self.first_symbol = (coreset >> 4) & 15
        self.extended_cp = (coreset >> 8) & 1
        self.interleaved = (coreset >> 12) & 1
        self.bundle_field = (coreset >> 16) & 7
        self.interleaver = (coreset >> 20) & 7
        self.precoder_all = (coreset >> 24) & 1
        self.antennas = (coreset >> 28) & 7
        self.crb_offset = regs[3] & 0x1FF
        self.slot = (regs[3] >> 16) & 0x3FF
        self.dmrs_id = regs[4] & 0xFFFF
        self.shift = (regs[4] >> 16) & 0x3FF
        self.window = regs[5] & 7
        self.llr_scale = (regs[5] >> 8) & 0xFF
        self.fallback = regs[6] & 0xFFFFFFFF
        self.set_groups = [g for g in range(45) if (self.groups >> g) & 1]
        self.bundle = self.bundle_field if self.interleaved else 6

    def legal(self):
        g, d, lb, r = len(self.set_groups), self.duration, self.bundle_field, self.interleaver
        if g == 0 or g * d > 32 or d not in (1, 2, 3):
            return False
        if self.first_symbol + d > (12 if self.extended_cp else 14):
            return False
        if self.antennas not in (1, 2, 3, 4) or self.window not in (1, 3, 5):
            return False
        if not self.interleaved:
            return lb == 6
        if lb not in ((3, 6) if d == 3 else (2, 6)) or r not in (2, 3, 6):
            return False
        return (6 * g * d) % (lb * r) == 0 and self.shift <= 1007

    def derive(self):
        d = self.duration
        self.n_rb = 6 * len(self.set_groups)
        self.n_reg = self.n_rb * d
        self.n_cce = len(self.set_groups) * d
        self.n_bundles = self.n_reg // self.bundle
        self.beats = 6 * self.n_rb * d * self.antennas
        self.crb = [self.crb_offset + 6 * g + j for g in self.set_groups for j in range(6)]
        self.group = [g for g in self.set_groups for _ in range(6)]
        if self.precoder_all:
            self.region = []
            index = -1
            for n in range(self.n_rb):
                if n % 6 == 0 and (n == 0 or self.group[n] != self.group[n - 1] + 1):
                    index += 1
                self.region.append(index)
        else:
            rbs = self.bundle // d
            self.region = [n // rbs for n in range(self.n_rb)]
        return self


# ----------------------------------------------------------------------------
# Sequences, from py3gpp
# ----------------------------------------------------------------------------

def dmrs_init(cfg, symbol):
    slot_symbols = 12 if cfg.extended_cp else 14
    s = cfg.first_symbol + symbol
    return (2**17 * (slot_symbols * cfg.slot + s + 1) * (2 * cfg.dmrs_id + 1) +
            2 * cfg.dmrs_id) % 2**31


def prbs(c_init, length):
    return [int(b) for b in nrPRBS(int(c_init), int(length))]


def pilot_signs(cfg):
    """signs[rb][symbol][k'] = (a, b)"""
    length = 2 * (3 * max(cfg.crb) + 3)
    signs = [[None] * cfg.duration for _ in range(cfg.n_rb)]
    for symbol in range(cfg.duration):
        c = prbs(dmrs_init(cfg, symbol), length)
        for n in range(cfg.n_rb):
            row = []
            for k in range(3):
                m = 3 * cfg.crb[n] + k
                row.append((1 - 2 * c[2 * m], 1 - 2 * c[2 * m + 1]))
            signs[n][symbol] = row
    return signs


# ----------------------------------------------------------------------------
# TS 38.211 section 7.3.2.2 mapping, written from the standard
# ----------------------------------------------------------------------------

def bundle_interleaver(cfg):
    """f as a list over x, from the CCE-to-REG mapping of TS 38.211 section 7.3.2.2."""
    n_bundles = cfg.n_reg // cfg.bundle
    if not cfg.interleaved:
        return list(range(n_bundles))
    big_r = cfg.interleaver
    big_c = cfg.n_reg // (cfg.bundle * big_r)
    f = [0] * n_bundles
    for c in range(big_c):
        for r in range(big_r):
            f[c * big_r + r] = (r * big_c + c + cfg.shift) % n_bundles
    return f


def cce_regs(cfg, cce):
    """REG indices of CCE j: bundles f(6j/L_b + i), each of L_b REGs."""
    f = bundle_interleaver(cfg)
    per_cce = 6 // cfg.bundle
    regs = []
    for i in range(per_cce):
        bundle = f[6 * cce // cfg.bundle + i]
        regs.extend(range(bundle * cfg.bundle, (bundle + 1) * cfg.bundle))
    return regs


def candidate_order(cfg, level, candidate):
    """(REG, data RE) of the candidate, first by subcarrier, then by symbol."""
    regs = []
    for cce in range(candidate * level, (candidate + 1) * level):
        regs.extend(cce_regs(cfg, cce))
    res = []
    for reg in regs:
        rb, symbol = divmod(reg, cfg.duration)
        for index, sc in enumerate(DATA_SC):
            res.append((symbol, 12 * rb + sc, reg, index))
    res.sort()
    return [(reg, index) for _, _, reg, index in res]


# ----------------------------------------------------------------------------
# Bit-true twin, written from the specification
# ----------------------------------------------------------------------------

def floor_shift(value, shift):
    return value >> shift  # Python shifts of negative integers floor


def received(cfg, beats):
    """y[rb][symbol][antenna][subcarrier] = (I, Q) as Python integers."""
    words = []
    for beat in beats:
        words.append(beat & 0xFFFFFFFF)
        words.append(beat >> 32)
    y = np.zeros((cfg.n_rb, cfg.duration, cfg.antennas, 12, 2), dtype=np.int64)
    index = 0
    for n in range(cfg.n_rb):
        for symbol in range(cfg.duration):
            for a in range(cfg.antennas):
                for sc in range(12):
                    word = words[index]
                    index += 1
                    i_part, q_part = word & 0xFFFF, word >> 16
                    y[n, symbol, a, sc, 0] = i_part - 65536 if i_part >= 32768 else i_part
                    y[n, symbol, a, sc, 1] = q_part - 65536 if q_part >= 32768 else q_part
    return y


def gain_of(energy, numerator):
    if energy == 0:
        return 65535, 0, True
    if numerator == 0:
        return 0, 0, False
    for t in range(-80, 120):
        g = (numerator << t) // energy if t >= 0 else numerator // (energy << -t)
        if g >= 2**15:
            assert g < 2**16
            return g, t + 2, False
    raise ValueError("no gain shift")


def llr_of(mantissa, exponent, gain, shift):
    p = mantissa * gain
    s = shift - exponent
    if s <= 0:
        value = p * 2**(-s)
    else:
        magnitude = (abs(p) + 2**(s - 1)) >> s
        value = magnitude if p >= 0 else -magnitude
    return max(-LLR_MAX, min(LLR_MAX, value))


def twin(cfg, beats):
    d, antennas = cfg.duration, cfg.antennas
    y = received(cfg, beats)
    signs = pilot_signs(cfg)
    out = {}

    # LS and time sums
    ls = {}
    tsum = {}
    for a in range(antennas):
        for n in range(cfg.n_rb):
            for k in range(3):
                total = [0, 0]
                for symbol in range(d):
                    sa, sb = signs[n][symbol][k]
                    yi, yq = (int(v) for v in y[n, symbol, a, PILOT_SC[k]])
                    e = (sa * yi + sb * yq, sa * yq - sb * yi)
                    ls[a, n, symbol, k] = e
                    total[0] += e[0]
                    total[1] += e[1]
                tsum[a, n, k] = tuple(total)
    out["ls"] = ls

    # Smoothing inside regions
    half = (cfg.window - 1) // 2
    hest, pilot_n = {}, {}
    regions = sorted(set(cfg.region))
    for region in regions:
        rbs = [n for n in range(cfg.n_rb) if cfg.region[n] == region]
        pilots = [(n, k) for n in rbs for k in range(3)]
        for q, (n, k) in enumerate(pilots):
            window = [pilots[w] for w in range(q - half, q + half + 1) if 0 <= w < len(pilots)]
            count = d * len(window)
            pilot_n[n, k] = count
            for a in range(antennas):
                s_i = sum(tsum[a, wn, wk][0] for wn, wk in window)
                s_q = sum(tsum[a, wn, wk][1] for wn, wk in window)
                hest[a, n, k] = (floor_shift(s_i * RECIPROCAL[count] + 2**15, 16),
                                 floor_shift(s_q * RECIPROCAL[count] + 2**15, 16))
    out["hest"] = hest

    # Interpolation by quarters
    chan = {}
    for a in range(antennas):
        for n in range(cfg.n_rb):
            lowest = n == 0 or cfg.region[n - 1] != cfg.region[n]
            highest = n == cfg.n_rb - 1 or cfg.region[n + 1] != cfg.region[n]
            p0, p1, p2 = hest[a, n, 0], hest[a, n, 1], hest[a, n, 2]
            below = None if lowest else hest[a, n - 1, 2]
            above = None if highest else hest[a, n + 1, 0]

            def mix(wa, pa, wb, pb):
                return tuple(floor_shift(wa * pa[part] + wb * pb[part] + 2, 2) for part in (0, 1))

            chan[a, n, 0] = p0 if lowest else mix(1, below, 3, p0)
            chan[a, n, 2] = mix(3, p0, 1, p1)
            chan[a, n, 3] = mix(2, p0, 2, p1)
            chan[a, n, 4] = mix(1, p0, 3, p1)
            chan[a, n, 6] = mix(3, p1, 1, p2)
            chan[a, n, 7] = mix(2, p1, 2, p2)
            chan[a, n, 8] = mix(1, p1, 3, p2)
            chan[a, n, 10] = p2 if highest else mix(3, p2, 1, above)
            chan[a, n, 11] = p2 if highest else mix(2, p2, 2, above)
    out["chan"] = chan

    # MRC, exponent and mantissas
    z, store = {}, {}
    for n in range(cfg.n_rb):
        for symbol in range(d):
            reg = n * d + symbol
            parts = []
            for index, sc in enumerate(DATA_SC):
                z_i = z_q = 0
                for a in range(antennas):
                    h_i, h_q = chan[a, n, sc]
                    yi, yq = (int(v) for v in y[n, symbol, a, sc])
                    z_i += h_i * yi + h_q * yq
                    z_q += h_i * yq - h_q * yi
                z[reg, index] = (z_i, z_q)
                parts.extend([z_i, z_q])
            exponent = 15
            for x in range(16):
                if all(abs(v) >> (Z_SHIFT + x) <= MANT_MAX for v in parts):
                    exponent = x
                    break
            mantissas = []
            for v in parts:
                m = min(MANT_MAX, abs(v) >> (Z_SHIFT + exponent))
                mantissas.append(-m if v < 0 else m)
            store[reg] = (exponent, mantissas)
    out["z"] = z
    out["store"] = store

    # Noise, weight, power and gain
    energy = weight = power = 0
    for a in range(antennas):
        for n in range(cfg.n_rb):
            for k in range(3):
                h = hest[a, n, k]
                weight += d * DOF_WEIGHT[pilot_n[n, k]]
                power += h[0] ** 2 + h[1] ** 2
                for symbol in range(d):
                    e = ls[a, n, symbol, k]
                    energy += (e[0] - h[0]) ** 2 + (e[1] - h[1]) ** 2
    flags = 0
    used_energy, used_weight = energy, weight
    if weight == 0:
        used_energy, used_weight = cfg.fallback, FALLBACK_Q
        flags |= 2
    gain, shift, zero = gain_of(used_energy, cfg.llr_scale * used_weight)
    if zero:
        flags |= 1
    out["meas"] = {"energy": energy, "weight": weight, "power": power,
                   "pilots": 3 * cfg.n_rb * antennas, "gain": gain, "shift": shift}
    out["flags"] = flags
    return out


def twin_image(cfg, result, level, rnti, n_id):
    if level not in LEVELS or cfg.n_cce // level == 0:
        return None
    llrs = [0] * (CCE_LLRS * cfg.n_cce)
    scramble = prbs((rnti * 2**16 + n_id) % 2**31, CCE_LLRS * level)
    meas = result["meas"]
    for candidate in range(cfg.n_cce // level):
        base = CCE_LLRS * level * candidate
        for i, (reg, index) in enumerate(candidate_order(cfg, level, candidate)):
            exponent, mantissas = result["store"][reg]
            for part in (0, 1):
                value = llr_of(mantissas[2 * index + part], exponent, meas["gain"], meas["shift"])
                if scramble[2 * i + part]:
                    value = -value
                llrs[base + 2 * i + part] = value
    beats = []
    for b in range((len(llrs) + 7) // 8):
        word = 0
        for m in range(8):
            if 8 * b + m < len(llrs):
                word |= (llrs[8 * b + m] & 0x3F) << (6 * m)
        beats.append(word)
    return beats


# ----------------------------------------------------------------------------
# Random legal configurations
# ----------------------------------------------------------------------------

def random_groups(rng, count):
    chosen = rng.sample(range(45), count)
    return sum(1 << g for g in chosen)


def random_config(rng, most_groups=4):
    while True:
        duration = rng.choice((1, 2, 3))
        count = rng.randint(1, min(most_groups, 32 // duration))
        interleaved = rng.random() < 0.5
        bundle = rng.choice((3, 6) if duration == 3 else (2, 6)) if interleaved else 6
        interleaver = rng.choice((2, 3, 6))
        if interleaved and (6 * count * duration) % (bundle * interleaver):
            continue
        slot_symbols = 14
        extended = rng.random() < 0.2
        if extended:
            slot_symbols = 12
        regs = make_regs(random_groups(rng, count), duration=duration,
                         first_symbol=rng.randint(0, slot_symbols - duration),
                         extended_cp=int(extended), interleaved=int(interleaved), bundle=bundle,
                         interleaver=interleaver, precoder_all=rng.randint(0, 1),
                         antennas=rng.randint(1, 4), crb_offset=rng.randint(0, 511),
                         slot=rng.randint(0, 1023), dmrs_id=rng.randint(0, 65535),
                         shift=rng.randint(0, 1007), window=rng.choice((1, 3, 5)),
                         llr_scale=rng.randint(1, 255), fallback=rng.randint(0, 2**32 - 1))
        return regs


# ----------------------------------------------------------------------------
# (1) DMRS and (2) scrambling against nrPRBS
# ----------------------------------------------------------------------------

def check_dmrs(model, regs):
    cfg = Config(regs).derive()
    if model.configure(regs) != 0:
        return False, "configuration refused"
    signs = pilot_signs(cfg)
    mismatches = 0
    for n in range(cfg.n_rb):
        for symbol in range(cfg.duration):
            for k in range(3):
                got = (model.lib.hfs_demod_pilot_sign(n, symbol, k, 0),
                       model.lib.hfs_demod_pilot_sign(n, symbol, k, 1))
                mismatches += got != signs[n][symbol][k]
    checked = cfg.n_rb * cfg.duration * 3
    return mismatches == 0, f"{checked} pilots, {mismatches} differ"


def check_scrambling(model):
    cases = [(0, 0), (0xFFFF, 0xFFFF), (0x8001, 17), (0x4601, 1007), (1, 65535), (0xC000, 0)]
    length = CCE_LLRS * 16
    bad = []
    for rnti, n_id in cases:
        expected = prbs((rnti * 2**16 + n_id) % 2**31, length)
        got = [model.lib.hfs_demod_scramble_bit(rnti, n_id, i) for i in range(length)]
        if got != expected:
            bad.append(f"{rnti:#x}/{n_id}")
    return not bad, f"{len(cases)} sequences of {length} bits" + (f", differ: {bad}" if bad else "")


# ----------------------------------------------------------------------------
# (3) LS estimate against double-precision LS on every pilot phase
# ----------------------------------------------------------------------------

def pack_load(cfg, samples):
    """samples[rb][symbol][antenna][subcarrier] = (I, Q) -> beats"""
    words = []
    for n in range(cfg.n_rb):
        for symbol in range(cfg.duration):
            for a in range(cfg.antennas):
                for sc in range(12):
                    i_part, q_part = samples[n][symbol][a][sc]
                    words.append((i_part & 0xFFFF) | (q_part & 0xFFFF) << 16)
    return [words[2 * b] | words[2 * b + 1] << 32 for b in range(len(words) // 2)]


def check_ls(model, random_pilots, seed):
    rng = random.Random(seed)
    regs = make_regs(0b1011, duration=3, antennas=2, crb_offset=3, slot=9, dmrs_id=501,
                     first_symbol=2)
    cfg = Config(regs).derive()
    if model.configure(regs) != 0:
        return False, "configuration refused"

    def draw():
        if random_pilots:
            return (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
        return (23170, 23170)

    samples = [[[[draw() for _ in range(12)] for _ in range(cfg.antennas)]
                for _ in range(cfg.duration)] for _ in range(cfg.n_rb)]
    model.run(pack_load(cfg, samples))
    signs = pilot_signs(cfg)
    phases = set()
    worst = 0.0
    for a in range(cfg.antennas):
        for n in range(cfg.n_rb):
            for symbol in range(cfg.duration):
                for k in range(3):
                    sa, sb = signs[n][symbol][k]
                    phases.add((sa, sb))
                    pilot = complex(sa, sb) / math.sqrt(2.0)
                    y = complex(*samples[n][symbol][a][PILOT_SC[k]])
                    reference = y * pilot.conjugate() * math.sqrt(2.0)
                    e = model.pair(model.lib.hfs_demod_ls, a, n, symbol, k)
                    worst = max(worst, abs(complex(*e) - reference))
    ok = worst < 1e-6 and len(phases) == 4
    return ok, f"{len(phases)} pilot phases, largest error {worst:.3g}"


# ----------------------------------------------------------------------------
# (4) Bit-true stages against the twin
# ----------------------------------------------------------------------------

def compare_stages(model, result):
    errors = []
    for (a, n, symbol, k), value in result["ls"].items():
        if model.pair(model.lib.hfs_demod_ls, a, n, symbol, k) != value:
            errors.append(f"ls a{a} rb{n} l{symbol} p{k}")
    for (a, n, k), value in result["hest"].items():
        if model.pair(model.lib.hfs_demod_hest, a, n, k) != value:
            errors.append(f"smoothed a{a} rb{n} p{k}")
    for (a, n, sc), value in result["chan"].items():
        if model.pair(model.lib.hfs_demod_chan, a, n, sc) != value:
            errors.append(f"interpolated a{a} rb{n} sc{sc}")
    for (reg, index), value in result["z"].items():
        if model.z(reg, index) != value:
            errors.append(f"mrc reg{reg} re{index}")
    for reg, (exponent, mantissas) in result["store"].items():
        got = [model.lib.hfs_demod_mantissa(reg, i // 2, i % 2) for i in range(18)]
        if model.lib.hfs_demod_exponent(reg) != exponent or got != mantissas:
            errors.append(f"store reg{reg}")
    meas = model.measurements()
    if meas != result["meas"]:
        errors.append(f"measurements {meas} against {result['meas']}")
    return errors


def check_random_case(model, seed, fixed_regs=None):
    rng = random.Random(seed)
    regs = random_config(rng, most_groups=3 if seed % 4 else 8)
    if fixed_regs:
        regs = fixed_regs
    if seed % 5 == 0:
        regs[2] &= ~0x3
        regs[2] |= 1
        regs[5] = (regs[5] & ~0x7) | 1
        if seed % 10 == 0:
            regs[6] = 0
    if seed % 7 == 0:
        regs[5] &= ~0xFF00
    cfg = Config(regs).derive()
    if not cfg.legal():
        regs = make_regs(0b11, window=1, fallback=seed)
        cfg = Config(regs).derive()
    if model.configure(regs) != 0:
        return False, "configuration refused"
    snr = rng.choice((NO_NOISE, 3000, 1000, 0, -500))
    amplitude = rng.choice((40, 700, 3000, 12000, 30000))
    beats = model.stimulus(rng.randint(1, 2**31 - 1), snr, rng.randint(0, 2), amplitude)
    if len(beats) != cfg.beats:
        return False, f"stimulus has {len(beats)} beats, not {cfg.beats}"
    flags = model.run(beats)
    result = twin(cfg, beats)
    errors = compare_stages(model, result)
    if flags != result["flags"]:
        errors.append(f"flags {flags} against {result['flags']}")
    images = 0
    for level in LEVELS + (3, 32):
        rnti, n_id = rng.randint(0, 65535), rng.randint(0, 65535)
        expected = twin_image(cfg, result, level, rnti, n_id)
        got = model.image(level, rnti, n_id)
        if got != expected:
            errors.append(f"image L{level} rnti {rnti:#x} n_id {n_id}")
        images += expected is not None
    detail = (f"{cfg.n_cce} CCEs D{cfg.duration} A{cfg.antennas} W{cfg.window} "
              f"{'interleaved' if cfg.interleaved else 'plain'} L_b{cfg.bundle} "
              f"{'all' if cfg.precoder_all else 'bundle'}, {images} images")
    if errors:
        detail += ", differ: " + "; ".join(errors[:6])
    return not errors, detail


def check_exponent_edges(model):
    """Pilots c(a, b) give h = 2c exactly, so data REs put |v| on the exponent edges."""
    regs = make_regs(0b1, duration=1, antennas=4, window=1, llr_scale=200, fallback=1000)
    cfg = Config(regs).derive()
    if model.configure(regs) != 0:
        return False, "configuration refused"
    signs = pilot_signs(cfg)
    samples = []
    for n in range(cfg.n_rb):
        c = 32767 if n == 5 else 512
        data = {0: 63, 1: 64, 2: -63, 3: -64, 4: 0, 5: -32768}[n]
        row = []
        for a in range(cfg.antennas):
            res = []
            for sc in range(12):
                if sc in PILOT_SC:
                    sa, sb = signs[n][0][PILOT_SC.index(sc)]
                    res.append((c * sa, c * sb))
                else:
                    res.append((data, data if sc == 0 else 0))
            row.append(res)
        samples.append([row])
    beats = pack_load(cfg, samples)
    model.run(beats)
    result = twin(cfg, beats)
    errors = compare_stages(model, result)
    exponents = sorted({result["store"][reg][0] for reg in range(cfg.n_reg)})
    saturated = MANT_MAX in [abs(m) for m in result["store"][5][1]]
    for level in (1,):
        if model.image(level, 3, 4) != twin_image(cfg, result, level, 3, 4):
            errors.append("image")
    ok = not errors and exponents == [0, 1, 15] and saturated
    return ok, f"exponents {exponents}, saturated mantissa {saturated}" + (
        f", differ: {errors[:4]}" if errors else "")


def check_gain(model, seed):
    rng = random.Random(seed)
    cases = [(0, 5), (0, 0), (7, 0), (1, 2**32 - 1), (2**47 - 1, 2048), (2**48 - 1, 2048 * 255),
             (1, 1), (3, 65536), (2**32 - 1, 2048)]
    for _ in range(2000):
        cases.append((rng.randint(1, 2**rng.randint(1, 47)), rng.randint(1, 2**rng.randint(11, 32) - 1)))
    bad = []
    for energy, numerator in cases:
        gain, shift, zero = gain_of(energy, numerator)
        if model.gain_of(energy, numerator) != (gain, shift, 1 if zero else 0):
            bad.append((energy, numerator))
    return not bad, f"{len(cases)} divisions" + (f", differ: {bad[:4]}" if bad else "")


def check_dpi_protocol(model):
    """Wrong beat counts, refused configurations and images without a load."""
    errors = []
    regs = make_regs(0b1, duration=2, antennas=2)
    model.configure(regs)
    beats = model.stimulus(5, 1500, 1, 3000)
    if model.run(beats[:-1]) != -1:
        errors.append("short load accepted")
    if model.image(1, 1, 1) is not None:
        errors.append("image after a short load")
    if model.run(beats + beats[:1]) != -1:
        errors.append("long load accepted")
    if model.run(beats) < 0:
        errors.append("good load refused")
    good = model.measurements()
    if model.configure(make_regs(0b1, duration=0)) != 1:
        errors.append("duration 0 accepted")
    if model.image(2, 1, 1) is None:
        errors.append("refused START dropped the good load")
    if model.image(4, 1, 1) is not None:
        errors.append("image with no whole candidate")
    model.configure(regs)
    if model.image(1, 1, 1) is not None:
        errors.append("image after START before the load")
    if model.measurements() != good:
        errors.append("START changed the measurements")
    return not errors, "; ".join(errors)


def check_cli(model, cli, work):
    regs = make_regs(0b110, duration=2, antennas=3, interleaved=1, bundle=2, interleaver=3,
                     shift=5, window=5, llr_scale=40)
    work.mkdir(parents=True, exist_ok=True)
    path = work / "cli_load.hex"
    arguments = [cli, "-c", ",".join(hex(r) for r in regs), "-g", "77,800,2,2500",
                 "-w", str(path), "-l", "2,1234,99", "-l", "8,1,2"]
    result = subprocess.run(arguments, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        return False, f"exit {result.returncode}: {result.stderr.strip()}"
    lines = result.stdout.splitlines()
    model.configure(regs)
    beats = model.stimulus(77, 800, 2, 2500)
    model.run(beats)
    written = [int(line, 16) for line in path.read_text().split()]
    errors = []
    if written != beats:
        errors.append("written load differs from the DPI stimulus")
    expected_image = model.image(2, 1234, 99)
    start = lines.index(f"image 2 1234 99 {len(expected_image)}")
    printed = [int(line, 16) for line in lines[start + 1:start + 1 + len(expected_image)]]
    if printed != expected_image:
        errors.append("printed image differs from the DPI image")
    if "image 8 1 2 none" not in lines:
        errors.append("level 8 on 4 CCEs not reported as none")
    refused = subprocess.run([cli, "-c", ",".join(hex(r) for r in make_regs(0, duration=1)),
                              "-i", str(path)], capture_output=True, text=True, check=False)
    if refused.returncode != REFUSED_EXIT:
        errors.append(f"empty map gave exit {refused.returncode}")
    perfect = subprocess.run([cli, "-c", ",".join(hex(r) for r in regs), "-i", str(path),
                              "-t", str(path) + ".truth", "-m", "perfect", "-l", "1,3,4"],
                             capture_output=True, text=True, check=False)
    if perfect.returncode != 0 or not any(l.startswith("sigma2 ") for l in perfect.stdout.splitlines()):
        errors.append("perfect mode from files failed")
    return not errors, "; ".join(errors)


# ----------------------------------------------------------------------------
# (5) Legality of section 10.1
# ----------------------------------------------------------------------------

ILLEGAL_CASES = {
    "no_groups": make_regs(0),
    "cce_33": make_regs((1 << 11) - 1, duration=3),
    "duration_0": make_regs(0b1, duration=0),
    "symbol_past_slot": make_regs(0b1, duration=2, first_symbol=13),
    "symbol_past_extended_slot": make_regs(0b1, duration=1, first_symbol=12, extended_cp=1),
    "symbol_field_15": make_regs(0b1, duration=1, first_symbol=15),
    "antennas_0": make_regs(0b1, antennas=0),
    "antennas_5": make_regs(0b1, antennas=5),
    "antennas_7": make_regs(0b1, antennas=7),
    "window_0": make_regs(0b1, window=0),
    "window_2": make_regs(0b1, window=2),
    "window_7": make_regs(0b1, window=7),
    "plain_bundle_2": make_regs(0b1, bundle=2),
    "plain_bundle_0": make_regs(0b1, bundle=0),
    "interleaved_bundle_3_d1": make_regs(0b11, interleaved=1, bundle=3, interleaver=2),
    "interleaved_bundle_2_d3": make_regs(0b11, duration=3, interleaved=1, bundle=2, interleaver=3),
    "interleaved_bundle_4": make_regs(0b1111, duration=2, interleaved=1, bundle=4, interleaver=2),
    "interleaver_4": make_regs(0b11, interleaved=1, bundle=2, interleaver=4),
    "interleaver_1": make_regs(0b11, interleaved=1, bundle=2, interleaver=1),
    "not_divisible": make_regs(0b1, interleaved=1, bundle=6, interleaver=2),
    "not_divisible_d3": make_regs(0b1, duration=3, interleaved=1, bundle=6, interleaver=6),
    "shift_1008": make_regs(0b11, interleaved=1, bundle=2, interleaver=2, shift=1008),
    "shift_1023": make_regs(0b11, interleaved=1, bundle=2, interleaver=2, shift=1023),
}

LEGAL_CASES = {
    "one_group": make_regs(0b1),
    "cce_32": make_regs((1 << 32) - 1, duration=1),
    "cce_32_d2": make_regs((1 << 16) - 1 << 29, duration=2, antennas=4),
    "group_44_only": make_regs(1 << 44, duration=3, first_symbol=11, window=5),
    "last_symbols_extended": make_regs(0b1, duration=3, first_symbol=9, extended_cp=1),
    "plain_ignores_r_and_shift": make_regs(0b1, interleaver=7, shift=1023),
    "interleaved_shift_1007": make_regs(0b11, interleaved=1, bundle=2, interleaver=6, shift=1007),
    "interleaved_d3_bundle_3": make_regs(0b1, duration=3, interleaved=1, bundle=3, interleaver=6),
    "any_slot_offset_id_scale": make_regs(0b1, crb_offset=511, slot=1023, dmrs_id=65535,
                                          llr_scale=0, fallback=2**32 - 1),
}


def check_legality(model, regs, expect_legal):
    if Config(regs).legal() != expect_legal:
        return False, "the twin disagrees with the case label"
    result = model.configure(regs)
    ok = result == (0 if expect_legal else 1)
    detail = f"configure gave {result}"
    if ok and expect_legal:
        cfg = Config(regs).derive()
        sizes = (model.lib.hfs_demod_beats(), model.lib.hfs_demod_cce_count())
        ok = sizes == (cfg.beats, cfg.n_cce)
        detail += f", beats and CCEs {sizes} against {(cfg.beats, cfg.n_cce)}"
    return ok, detail


def check_legality_random(model, seed):
    rng = random.Random(seed)
    mismatches, legal = 0, 0
    trials = 4000
    for _ in range(trials):
        regs = random_config(rng, most_groups=12)
        field = rng.randint(0, 6)
        if field == 0:
            regs[0], regs[1] = rng.getrandbits(32), rng.getrandbits(32)
        elif field == 1:
            regs[2] = rng.getrandbits(32)
        elif field == 2:
            regs[2] ^= 1 << rng.randint(0, 31)
        elif field == 3:
            regs[4] = rng.getrandbits(32)
        elif field == 4:
            regs[5] = rng.getrandbits(32)
        expected = Config(regs).legal()
        legal += expected
        if model.configure(regs) != (0 if expected else 1):
            mismatches += 1
    return mismatches == 0, f"{trials} register sets, {legal} legal, {mismatches} differ"


# ----------------------------------------------------------------------------
# (6) Bit-true against double precision
# ----------------------------------------------------------------------------

def check_float(model, regs, snr, channel, amplitude, limit):
    """Mean LLR difference against the unrounded algorithm, saturated alike.
    The final rounding alone gives a quarter of an LSB on average."""
    if model.configure(regs) != 0:
        return False, "configuration refused"
    cfg = Config(regs).derive()
    model.stimulus(31, snr, channel, amplitude)
    model.lib.hfs_demod_run_stimulus()
    if model.lib.hfs_demod_float(0) != 0:
        return False, "float run refused"
    total, count, far = 0.0, 0, 0
    for level in (1, 4):
        n = model.lib.hfs_demod_image(level, 0x4321, 77)
        if n < 0:
            continue
        m = model.lib.hfs_demod_image_float(level, 0x4321, 77, 0)
        for i in range(m):
            fixed = model.lib.hfs_demod_image_llr(i)
            exact = max(-LLR_MAX, min(LLR_MAX, model.lib.hfs_demod_image_float_llr(i)))
            total += abs(fixed - exact)
            count += 1
            far += abs(fixed - exact) > 2.0
    mean = total / count
    sigma2 = model.lib.hfs_demod_float_sigma2()
    meas = model.measurements()
    fixed_sigma2 = 2048.0 * meas["energy"] / meas["weight"]
    sigma_error = abs(fixed_sigma2 - sigma2) / sigma2
    ok = mean < limit and sigma_error < 1e-3
    return ok, (f"{count} LLRs of {cfg.n_cce} CCEs, mean difference {mean:.3f} (limit {limit}), "
                f"{far} beyond 2, noise variance {fixed_sigma2:.1f} against {sigma2:.1f}")


def check_perfect(model):
    """True channel and noise: signs agree with the bit-true image where the
    LLR is clear, and the bit-true gain gives the max-log scale."""
    regs = make_regs(0b111, duration=2, antennas=2, window=5, llr_scale=16)
    model.configure(regs)
    model.stimulus(99, 1000, 1, 3000)
    model.lib.hfs_demod_run_stimulus()
    model.lib.hfs_demod_float(1)
    perfect_sigma2 = model.lib.hfs_demod_float_sigma2()
    count = model.lib.hfs_demod_image_float(1, 7, 8, 0)
    model.lib.hfs_demod_image(1, 7, 8)
    disagree, compared, ratios = 0, 0, []
    for i in range(count):
        perfect = model.lib.hfs_demod_image_float_llr(i)
        fixed = model.lib.hfs_demod_image_llr(i)
        if abs(perfect) > 2.0:
            compared += 1
            disagree += (perfect > 0) != (fixed > 0)
        if 2.0 < abs(perfect) < 25.0:
            ratios.append(fixed / perfect)
    scale = 3000 * math.sqrt(2.0 / 1.1)
    expected_sigma2 = scale**2 * 0.1 + 1.0 / 6.0
    ratio = sum(ratios) / len(ratios)
    ok = (disagree <= 0.01 * compared and 0.8 < ratio < 1.25 and
          abs(perfect_sigma2 - expected_sigma2) < 1e-6 * expected_sigma2)
    return ok, (f"{count} LLRs, {disagree} of {compared} signs differ, bit-true over perfect {ratio:.3f} "
                f"on {len(ratios)} LLRs, noise variance {perfect_sigma2:.1f}")


# ----------------------------------------------------------------------------
# (7) Owner table and candidate order against TS 38.211 section 7.3.2.2
# ----------------------------------------------------------------------------

def check_mapping(model, duration, bundle, interleaver):
    checked, errors = 0, []
    sizes = [g for g in range(1, 33 // duration) if (6 * g * duration) % (bundle * interleaver) == 0]
    for groups in sorted({sizes[0], sizes[len(sizes) // 2], sizes[-1]}):
        n_reg = 6 * groups * duration
        n_bundles = n_reg // bundle
        for shift in sorted({0, n_bundles - 1, n_bundles, 274, 1007}):
            regs = make_regs((1 << groups) - 1 << (45 - groups), duration=duration,
                             interleaved=1, bundle=bundle, interleaver=interleaver, shift=shift)
            cfg = Config(regs).derive()
            if model.configure(regs) != 0:
                errors.append(f"G{groups} shift {shift} refused")
                continue
            model.run(model.stimulus(groups, NO_NOISE, 0, 1000))
            f = bundle_interleaver(cfg)
            owner = [None] * n_bundles
            for cce in range(cfg.n_cce):
                for reg in cce_regs(cfg, cce)[::bundle]:
                    owner[reg // bundle] = cce
            got = [model.lib.hfs_demod_owner(b) for b in range(n_bundles)]
            if sorted(f) != list(range(n_bundles)) or got != owner:
                errors.append(f"owners G{groups} shift {shift}")
            for level in LEVELS:
                for candidate in range(cfg.n_cce // level):
                    expected = candidate_order(cfg, level, candidate)
                    reg, index = ctypes.c_int(), ctypes.c_int()
                    for i, pair in enumerate(expected):
                        model.lib.hfs_demod_candidate_re(level, candidate, i, ctypes.byref(reg),
                                                         ctypes.byref(index))
                        if (reg.value, index.value) != pair:
                            errors.append(f"order G{groups} shift {shift} L{level} c{candidate}")
                            break
            checked += 1
    return not errors and checked > 0, f"{checked} CORESETs" + (f", differ: {errors[:4]}" if errors else "")


def check_mapping_plain(model):
    errors, checked = [], 0
    for duration in (1, 2, 3):
        for groups in (1, 3, 32 // duration):
            regs = make_regs((1 << groups) - 1, duration=duration)
            cfg = Config(regs).derive()
            model.configure(regs)
            model.run(model.stimulus(3, NO_NOISE, 0, 1000))
            for level in LEVELS:
                for candidate in range(cfg.n_cce // level):
                    expected = candidate_order(cfg, level, candidate)
                    reg, index = ctypes.c_int(), ctypes.c_int()
                    for i, pair in enumerate(expected):
                        model.lib.hfs_demod_candidate_re(level, candidate, i, ctypes.byref(reg),
                                                         ctypes.byref(index))
                        if (reg.value, index.value) != pair:
                            errors.append(f"D{duration} G{groups} L{level} c{candidate}")
                            break
            checked += 1
    return not errors, f"{checked} CORESETs" + (f", differ: {errors[:4]}" if errors else "")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cli", default=str(ROOT / "build" / "demod_model" / "hfs_demod_cli"))
    parser.add_argument("--lib", default=str(ROOT / "build" / "demod_model" / "libhfs_demod.so"))
    args = parser.parse_args()
    work = pathlib.Path(args.cli).resolve().parent / "check"

    tally = Tally()
    try:
        model = Model(load_model(args.lib))
    except OSError as error:
        tally.record(False, "model_library", f"cannot load {args.lib}: {error}")
        print(f"{tally.passed} passed, {tally.failed} failed", flush=True)
        return 1

    # DMRS and scrambling sequences
    dmrs_cases = [
        ("dmrs_crb0_slot0", make_regs(0b1, duration=3)),
        ("dmrs_offset37_gaps", make_regs(0b101001, duration=2, first_symbol=5, crb_offset=37,
                                         slot=7, dmrs_id=1)),
        ("dmrs_offset511_group44", make_regs(1 << 44 | 1, duration=1, first_symbol=13,
                                             crb_offset=511, slot=1023, dmrs_id=65535)),
        ("dmrs_extended_cp", make_regs(0b110, duration=3, first_symbol=9, extended_cp=1,
                                       crb_offset=100, slot=319, dmrs_id=1007)),
    ]
    for name, regs in dmrs_cases:
        tally.guarded(name, lambda r=regs: check_dmrs(model, r))
    tally.guarded("scrambling_sequence", lambda: check_scrambling(model))

    # LS on every pilot phase
    tally.guarded("ls_fixed_pilot_23170", lambda: check_ls(model, False, 1))
    tally.guarded("ls_random_pilots", lambda: check_ls(model, True, 2))

    # Bit-true stages
    tally.guarded("gain_divider", lambda: check_gain(model, 3))
    tally.guarded("exponent_edges", lambda: check_exponent_edges(model))
    for seed in range(1, 41):
        tally.guarded(f"stages_seed{seed}", lambda s=seed: check_random_case(model, s))
    full_size = make_regs((1 << 16) - 1 << 20, duration=2, antennas=4, interleaved=1, bundle=6,
                          interleaver=2, shift=700, window=5, crb_offset=250, llr_scale=24)
    tally.guarded("stages_full_size", lambda: check_random_case(model, 41, full_size))
    tally.guarded("dpi_protocol", lambda: check_dpi_protocol(model))
    tally.guarded("cli_against_dpi", lambda: check_cli(model, args.cli, work))

    # Legality
    for name, regs in ILLEGAL_CASES.items():
        tally.guarded(f"illegal_{name}", lambda r=regs: check_legality(model, r, False))
    for name, regs in LEGAL_CASES.items():
        tally.guarded(f"legal_{name}", lambda r=regs: check_legality(model, r, True))
    tally.guarded("legality_random", lambda: check_legality_random(model, 4))

    # Double precision and perfect knowledge
    tally.guarded("float_noisy_d2_a2", lambda: check_float(
        model, make_regs(0b1111, duration=2, antennas=2, window=3), 1000, 2, 2000, 0.5))
    tally.guarded("float_noisy_d3_a4_all", lambda: check_float(
        model, make_regs(0b11011, duration=3, antennas=4, window=5, precoder_all=1,
                         llr_scale=8), 300, 1, 1500, 0.5))
    tally.guarded("perfect_knowledge", lambda: check_perfect(model))

    # Interleaver and candidate order
    for duration, bundles in ((1, (2, 6)), (2, (2, 6)), (3, (3, 6))):
        for bundle in bundles:
            for interleaver in (2, 3, 6):
                tally.guarded(f"mapping_d{duration}_lb{bundle}_r{interleaver}",
                              lambda d=duration, b=bundle, r=interleaver: check_mapping(model, d, b, r))
    tally.guarded("mapping_non_interleaved", lambda: check_mapping_plain(model))

    print(f"{tally.passed} passed, {tally.failed} failed", flush=True)
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
