#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_model.py : reference model against py3gpp stimulus
# ----------------------------------------------------------------------------
"""Usage: python3 dv/model/check_model.py [--cli BIN] [--unit BIN] [--lib SO] [--work DIR]"""

import argparse
import ctypes
import math
import pathlib
import subprocess
import sys
import traceback

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))

import hfs_nr  # noqa: E402
from py3gpp import nrPolarDecode  # noqa: E402
from py3gpp.helper import generate_5g_ranking  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

FOUND, NOT_FOUND, SKIPPED, INVALID = 0, 1, 2, 3
AGG_LEVELS      = (1, 2, 4, 8, 16)
CCE_SOFT_BITS   = 108
CCE_DEPTH       = 32
STORED_BEATS    = 432
QUEUE_DEPTH     = 48
L_MAX           = 8
REFUSED_EXIT    = 3

# False-alarm allowance: the count may exceed the expectation only by what a
# Poisson draw does with probability 1e-3.
FALSE_ALARM_TAIL = 1.0e-3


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
# Model driver
# ----------------------------------------------------------------------------

class Model:
    def __init__(self, cli, work):
        self.cli = str(cli)
        self.work = pathlib.Path(work)
        self.work.mkdir(parents=True, exist_ok=True)

    def run_job(self, path, l_max=L_MAX):
        """Records of a job file, the counters, and the exit status."""
        result = subprocess.run([self.cli, "-l", str(l_max), "-c", str(path)],
                                capture_output=True, text=True, check=False)
        if result.returncode == REFUSED_EXIT:
            return None, None, result.returncode
        if result.returncode != 0:
            raise RuntimeError(f"hfs_model_cli {path}: exit {result.returncode} {result.stderr}")
        beats, counters = [], None
        for line in result.stdout.splitlines():
            if line.startswith("# counters"):
                fields = line.split()
                counters = {"decoded": int(fields[2]), "duplicate": int(fields[3]),
                            "skipped": int(fields[4]), "invalid": int(fields[5]),
                            "records": int(fields[7]), "cce": int(fields[9])}
                continue
            parts = line.split()
            beats.append((int(parts[0], 16), len(parts) == 2 and parts[1] == "L"))
        return parse_records(beats), counters, 0

    def write_job(self, name, job):
        path = self.work / f"{name}.job"
        path.write_text(hfs_nr.format_job(job), encoding="ascii")
        return path

    def code(self, A, E, pbch=0):
        result = subprocess.run([self.cli, "-code", str(A), str(E), str(pbch)],
                                capture_output=True, text=True, check=True)
        fields = {}
        for line in result.stdout.splitlines():
            parts = line.split()
            fields[parts[0]] = parts[1:]
        if "none" in fields:
            return None
        return {"n_log2": int(fields["n_log2"][0]), "rm_mode": int(fields["rm_mode"][0]),
                "crc_init": int(fields["crc_init"][0], 16),
                "info": [int(v) for v in fields["info"]],
                "pi": [int(v) for v in fields["pi"]],
                "subblock": [int(v) for v in fields["subblock"]]}

    def batch(self, name, frames):
        """frames: dicts with precision, A, E, pbch, L, rnti, kind, values."""
        path = self.work / f"{name}.frames"
        with open(path, "w", encoding="ascii") as handle:
            for frame in frames:
                values = frame["values"]
                handle.write(f"frame {frame['precision']} {frame['A']} {frame['E']} "
                             f"{frame['pbch']} {frame['L']} {frame['rnti']:04x} "
                             f"{frame['kind']} {len(values)}\n")
                handle.write(" ".join(repr(float(v)) for v in values) + "\n")
        result = subprocess.run([self.cli, "-batch", str(path)], capture_output=True,
                                text=True, check=False)
        if result.returncode != 0:
            raise RuntimeError(f"hfs_model_cli -batch: exit {result.returncode} {result.stderr}")
        outcomes = []
        for line in result.stdout.splitlines():
            stopped, found, metric, selections, decided, payload, decisions = line.split()
            outcomes.append({
                "stopped": int(stopped), "found": int(found), "metric": float(metric),
                "selections": int(selections), "decided": int(decided),
                "payload": None if payload == "-" else [int(c) for c in payload],
                "decisions": [] if decisions == "-" else [int(c) for c in decisions]})
        if len(outcomes) != len(frames):
            raise RuntimeError(f"{len(frames)} frames in, {len(outcomes)} results out")
        return outcomes


# ----------------------------------------------------------------------------
# Record stream
# ----------------------------------------------------------------------------

def parse_records(beats):
    """Split beats at TLAST and decode each header (section 8.1)."""
    records, current = [], []
    for data, last in beats:
        current.append(data)
        if last:
            records.append(decode_record(current))
            current = []
    if current:
        raise ValueError("record stream ends without TLAST")
    return records


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def decode_record(words):
    header = words[0]
    record = {
        "index": field(header, 5, 0), "status": field(header, 7, 6),
        "first_member": field(header, 13, 8), "rnti_list": field(header, 15, 14),
        "rnti_entry": field(header, 18, 16), "pbch": field(header, 19, 19),
        "payload": field(header, 27, 20), "agg_level": field(header, 36, 32),
        "first_cce": field(header, 44, 40), "metric": field(header, 63, 48),
        "reserved": field(header, 31, 28) | field(header, 39, 37) | field(header, 47, 45),
        "beats": len(words), "bits": None, "tail": 0,
    }
    if record["status"] == FOUND:
        size = record["payload"]
        bits = [(words[1 + i // 64] >> (i % 64)) & 1 for i in range(size)
                if 1 + i // 64 < len(words)]
        record["bits"] = bits
        if size % 64 and len(words) > 1:
            record["tail"] = words[-1] >> (size % 64)
    return record


def record_shape_errors(record):
    """Beat count, reserved bits and payload padding of one record."""
    errors = []
    expected = 1 + (math.ceil(record["payload"] / 64) if record["status"] == FOUND else 0)
    if record["beats"] != expected:
        errors.append(f"record {record['index']} has {record['beats']} beats, not {expected}")
    if record["reserved"]:
        errors.append(f"record {record['index']} sets reserved header bits")
    if record["tail"]:
        errors.append(f"record {record['index']} sets payload bits past A")
    if record["status"] != FOUND and (record["metric"] or record["rnti_entry"]):
        errors.append(f"record {record['index']} is not FOUND but has a metric or entry")
    return errors


# ----------------------------------------------------------------------------
# Truth of a job
# ----------------------------------------------------------------------------

def truth_errors(job, records):
    """Compare records with the job's truth lines; returns error texts and tallies."""
    errors = []
    table = hfs_nr.rnti_table(job)
    by_index = {record["index"]: record for record in records}
    stats = {"found": 0, "absent": 0}
    for record in records:
        errors.extend(record_shape_errors(record))
    for truth in job["truth"]:
        index, kind = truth[0], truth[1]
        record = by_index.get(index)
        if record is None:
            errors.append(f"descriptor {index} has no record")
            continue
        if record["pbch"]:
            stats["found"] += kind == "found"
            if kind == "found" and (record["status"] != FOUND
                                    or record["bits"] != [int(b) for b in truth[3]]):
                errors.append(f"PBCH block: status {record['status']}, truth found")
            continue
        if kind == "found":
            stats["found"] += 1
            rnti, bits = truth[2], list(truth[3])
            if record["status"] != FOUND:
                errors.append(f"descriptor {index}: status {record['status']}, truth found")
                continue
            rnti_list = record["rnti_list"]
            entries = [8 * rnti_list + e for e in range(8)
                       if table[8 * rnti_list + e] == (rnti, 1)]
            entry = 8 * rnti_list + record["rnti_entry"]
            if not entries or entry != entries[0]:
                errors.append(f"descriptor {index}: entry {record['rnti_entry']} of list "
                              f"{rnti_list}, expected the lowest entry holding {rnti:04x}")
            if record["bits"] != bits:
                errors.append(f"descriptor {index}: payload differs from truth")
        elif kind == "absent":
            stats["absent"] += 1
            if record["status"] == FOUND:
                errors.append(f"descriptor {index}: FOUND, truth absent")
    return errors, stats


def check_job_file(model, path, l_max=L_MAX):
    job = hfs_nr.read_job(path)
    records, _, status = model.run_job(path, l_max)
    if status:
        return False, f"START refused (exit {status})"
    expected = len(job["desc"]) if job["mode"] == "pdcch" else 1
    errors, stats = truth_errors(job, records)
    if len(records) != expected:
        errors.append(f"{len(records)} records for {expected} descriptors")
    detail = f"{stats['found']} found, {stats['absent']} absent"
    return not errors, "; ".join(errors[:4]) if errors else detail


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------

def soft_bits(bits, style, rng):
    """Quantised soft bits of coded bits in one of the channel styles."""
    bits = np.asarray(bits, dtype=int)
    if style == "full":
        return np.where(bits == 0, 31, -32)
    if isinstance(style, int):
        return np.where(bits == 0, style, -style)
    return hfs_nr.quantise(hfs_nr.qpsk_llr(bits, style, rng))


def noise_bits(count, rng, es_n0_db=6.0):
    return hfs_nr.quantise(hfs_nr.noise_llr(count, es_n0_db, rng))


def largest_payload(level):
    return min(140, CCE_SOFT_BITS * level - 24)


# Candidate layouts over 32 CCEs: (first CCE, level, payload size or None)
LAYOUTS = [
    [(0, 16, None), (16, 8, None), (24, 4, None), (28, 2, 70), (30, 1, 23), (31, 1, 24)],
    [(0, 8, None), (8, 8, None), (16, 4, 140), (20, 4, None), (24, 2, 71), (26, 2, None),
     (28, 1, 24), (29, 1, 23), (30, 1, 12), (31, 1, 84)],
    [(0, 16, 140), (16, 16, 12)],
]


def dci_job(seed, list_size, style):
    """A blind-search job over one CORESET with clean DCIs, a wrong-RNTI DCI,
    a noise-only candidate, an overlapping level-8 descriptor and a shared
    hypothesis, each with its truth."""
    rng = np.random.default_rng(seed)
    layout = LAYOUTS[seed % len(LAYOUTS)]
    llr = noise_bits(CCE_DEPTH * CCE_SOFT_BITS, rng)

    # RNTI table: list 0 and 1 hold the DCI RNTIs, list 1 repeats one of
    # them in two entries, list 2 is enabled but never used by a DCI.
    values = [int(v) for v in rng.choice(np.arange(1, 65536), size=12, replace=False)]
    rnti = [(entry, values[entry], 1) for entry in range(6)]
    rnti += [(8 + 2, values[1], 1), (8 + 5, values[1], 1), (8 + 6, values[3], 1),
             (8 + 0, values[2], 0)]
    rnti += [(16, values[10], 1)]
    wrong_rnti = values[11]

    descs, truth = [], []
    noise_slot, wrong_slot = None, None
    if len(layout) > 2:
        noise_slot = int(rng.integers(0, len(layout)))
        wrong_slot = (noise_slot + 1) % len(layout)
    for slot, (first_cce, level, size) in enumerate(layout):
        A = size if size is not None else int(rng.integers(12, largest_payload(level) + 1))
        E = CCE_SOFT_BITS * level
        index = len(descs)
        span = slice(first_cce * CCE_SOFT_BITS, first_cce * CCE_SOFT_BITS + E)
        if slot == noise_slot:
            descs.append((first_cce, level, A, 0))
            truth.append((index, "absent"))
            continue
        payload = rng.integers(0, 2, A)
        if slot == wrong_slot:
            llr[span] = soft_bits(hfs_nr.dci_encode(payload, wrong_rnti, E), style, rng)
            descs.append((first_cce, level, A, 0))
            truth.append((index, "absent"))
            continue
        value = values[int(rng.integers(0, 6))]
        llr[span] = soft_bits(hfs_nr.dci_encode(payload, value, E), style, rng)
        descs.append((first_cce, level, A, 0))
        truth.append((index, "found", value, payload))

        # Shared hypothesis in list 1: found only when list 1 holds the RNTI
        if slot % 2 == 0:
            in_list1 = value in (values[1], values[3])
            descs.append((first_cce, level, A, 1))
            truth.append((index + 1, "found", value, payload) if in_list1
                         else (index + 1, "absent"))

        # First half of a level-16 DCI is the level-8 rate matching of it
        if level == 16:
            descs.append((first_cce, 8, A, 0))
            truth.append((len(descs) - 1, "found", value, payload))
            descs.append((first_cce + 8, 8, A, 0))
            truth.append((len(descs) - 1, "any"))

    return {"comments": [f"model check seed {seed}"], "mode": "pdcch",
            "list_size": list_size, "budget": 48, "rnti": rnti, "desc": descs,
            "truth": truth, "llr": llr}


def pbch_job(seed, list_size, style):
    rng = np.random.default_rng(seed)
    mib = rng.integers(0, 2, 24)
    coded, payload = hfs_nr.pbch_encode(mib, int(rng.integers(0, 1024)),
                                        int(rng.integers(0, 2)), int(rng.integers(0, 1008)))
    llr = soft_bits(coded, style, rng)
    return {"comments": [f"model check seed {seed}"], "mode": "pbch",
            "list_size": list_size, "budget": 48, "desc": [], "truth": [(0, "found", 0, payload)],
            "llr": llr}


# ----------------------------------------------------------------------------
# Checks: code construction
# ----------------------------------------------------------------------------

RM_NAMES = {"repetition": 0, "puncturing": 1, "shortening": 2}


def check_code_construction(model):
    mismatches, cases = [], 0
    for level in AGG_LEVELS:
        E = CCE_SOFT_BITS * level
        for A in range(12, 141):
            K = A + 24
            if K > E:
                continue
            cases += 1
            code = model.code(A, E)
            N = 2 ** hfs_nr.mother_code_log2(K, E)
            expected = {
                "n_log2": int(math.log2(N)),
                "rm_mode": RM_NAMES[hfs_nr.rate_matching_mode(K, E, N)],
                "info": [int(v) for v in hfs_nr.information_positions(K, E, N)],
                "pi": [int(v) for v in hfs_nr.crc_interleaver(K)],
                "subblock": [int(v) for v in hfs_nr.subblock_pattern(N)],
            }
            for key, value in expected.items():
                if code[key] != value:
                    mismatches.append(f"AL {level} A {A} {key}")
    return not mismatches, f"{cases} cases" if not mismatches else ", ".join(mismatches[:5])


def check_repetition_sets(model):
    """Without exclusions the information set is py3gpp's own ranking."""
    mismatches, cases = [], 0
    for A, E, pbch in [(32, 864, 1)] + [(A, E, 0) for A in range(12, 141, 4) for E in (864, 1728)]:
        K = A + 24
        code = model.code(A, E, pbch)
        _, info = generate_5g_ranking(int(K), 2 ** code["n_log2"])
        cases += 1
        if code["rm_mode"] != 0 or code["info"] != [int(v) for v in info]:
            mismatches.append(f"A {A} E {E}")
    return not mismatches, f"{cases} cases" if not mismatches else ", ".join(mismatches[:5])


def check_switch_points(model):
    expected = [(1, 23, 7, 1), (1, 24, 7, 2), (2, 70, 8, 1), (2, 71, 8, 2),
                (4, 12, 9, 1), (4, 140, 9, 1), (8, 140, 9, 0), (16, 12, 9, 0)]
    errors = []
    for level, A, n_log2, rm_mode in expected:
        code = model.code(A, CCE_SOFT_BITS * level)
        if (code["n_log2"], code["rm_mode"]) != (n_log2, rm_mode):
            errors.append(f"AL {level} A {A}: n {code['n_log2']} mode {code['rm_mode']}")
    if CCE_SOFT_BITS * 16 <= 3 * 512:
        errors.append("level 16 does not repeat beyond 3N")
    return not errors, "; ".join(errors)


# ----------------------------------------------------------------------------
# Checks: double precision against nrPolarDecode
# ----------------------------------------------------------------------------

FLOAT_POINTS = [  # (A, E, pbch, Es/N0 grid)
    (32, 864, 1, (-8.5, -7.5, -6.5)),
    (40, 864, 0, (-8.5, -7.5, -6.5)),
    (100, 864, 0, (-6.0, -5.0, -4.0)),
    (140, 1728, 0, (-8.0, -7.0, -6.0)),
]


def check_float_against_sc(model, frames_per_point=20):
    """At L = 1 the double-precision decode takes SC's decisions. Frames with
    no early stop must match nrPolarDecode bit for bit, and every frame must
    match it up to the leaf where the decode stopped."""
    rng = np.random.default_rng(7001)
    frames, references = [], []
    for A, E, pbch, grid in FLOAT_POINTS:
        K = A + 24
        for es_n0 in grid:
            for _ in range(frames_per_point):
                payload = rng.integers(0, 2, A)
                rnti = int(rng.integers(0, 65536))
                if pbch:
                    coded, payload = hfs_nr.pbch_encode(rng.integers(0, 2, 24),
                                                        int(rng.integers(0, 1024)), 0,
                                                        int(rng.integers(0, 1008)))
                    rnti = 0
                else:
                    coded = hfs_nr.dci_encode(payload, rnti, E)
                soft = hfs_nr.qpsk_llr(coded, es_n0, rng)
                chan = hfs_nr.rate_recover(soft, K, 512)
                block = nrPolarDecode(chan, K, E, 1, nmax=9, iil=True)
                pi = hfs_nr.crc_interleaver(K)
                frames.append({"precision": "float", "A": A, "E": E, "pbch": pbch, "L": 1,
                               "rnti": rnti, "kind": "chan", "values": chan})
                references.append((block, pi, payload))
    outcomes = model.batch("float_vs_sc", frames)

    complete, stopped, errors = 0, 0, []
    for number, (outcome, (block, pi, payload)) in enumerate(zip(outcomes, references)):
        A = len(payload)
        sc_decisions = [int(block[p]) for p in pi]
        if outcome["decisions"] != sc_decisions[:outcome["decided"]]:
            errors.append(f"frame {number}: decisions differ before leaf {outcome['decided']}")
            continue
        if outcome["stopped"]:
            stopped += 1
            continue
        complete += 1
        if outcome["decided"] != len(pi) or outcome["payload"] != [int(b) for b in block[:A]]:
            errors.append(f"frame {number}: payload differs from nrPolarDecode")
    if complete < 20 or stopped < 20:
        errors.append(f"only {complete} complete and {stopped} stopped frames compared")
    detail = f"{complete} complete frames equal, {stopped} stopped frames equal up to the stop"
    return not errors, "; ".join(errors[:4]) if errors else detail


def check_float_fixed_clean(model):
    """Both precisions find clean DCIs at every level and list size."""
    rng = np.random.default_rng(7002)
    frames, payloads = [], []
    for level in AGG_LEVELS:
        E = CCE_SOFT_BITS * level
        for list_size in (1, 2, 8):
            A = int(rng.integers(12, largest_payload(level) + 1))
            payload = rng.integers(0, 2, A)
            rnti = int(rng.integers(0, 65536))
            coded = hfs_nr.dci_encode(payload, rnti, E)
            quantised = soft_bits(coded, 6.0, rng)
            for precision, values in (("fixed", quantised), ("float", quantised / 4.0)):
                frames.append({"precision": precision, "A": A, "E": E, "pbch": 0,
                               "L": list_size, "rnti": rnti, "kind": "soft", "values": values})
                payloads.append([int(b) for b in payload])
    outcomes = model.batch("clean_both", frames)
    errors = [f"frame {n}" for n, (o, p) in enumerate(zip(outcomes, payloads))
              if not o["found"] or o["payload"] != p]
    return not errors, f"{len(frames)} frames" if not errors else ", ".join(errors[:6])


def check_small_codes(model):
    """py3gpp-based encodes at N = 32 and 64 (unit range, A below 12) decode."""
    rng = np.random.default_rng(7003)
    frames, payloads, sizes = [], [], set()
    for A, E in [(1, 25), (4, 32), (8, 32), (1, 30), (10, 40), (20, 50), (30, 64), (40, 64),
                 (16, 60), (2, 48)]:
        K = A + 24
        sizes.add(hfs_nr.mother_code_log2(K, E))
        for list_size in (1, 4, 8):
            payload = rng.integers(0, 2, A)
            rnti = int(rng.integers(0, 65536))
            coded = hfs_nr.dci_encode(payload, rnti, E)
            frames.append({"precision": "fixed", "A": A, "E": E, "pbch": 0, "L": list_size,
                           "rnti": rnti, "kind": "soft", "values": soft_bits(coded, 8, rng)})
            payloads.append([int(b) for b in payload])
    outcomes = model.batch("small_codes", frames)
    errors = [f"frame {n}" for n, (o, p) in enumerate(zip(outcomes, payloads))
              if not o["found"] or o["payload"] != p]
    if not {5, 6} <= sizes:
        errors.append(f"mother codes {sorted(sizes)} miss 32 or 64")
    return not errors, f"{len(frames)} frames, n in {sorted(sizes)}" if not errors \
        else ", ".join(errors[:6])


# ----------------------------------------------------------------------------
# Checks: jobs
# ----------------------------------------------------------------------------

def check_dci_job(model, seed, list_size, style):
    job = dci_job(seed, list_size, style)
    path = model.write_job(f"dci_{seed}_l{list_size}", job)
    return check_job_file(model, path)


def check_pbch(model, seed, list_size, style):
    path = model.write_job(f"pbch_{seed}_l{list_size}", pbch_job(seed, list_size, style))
    ok, detail = check_job_file(model, path)
    records, _, _ = model.run_job(path)
    header = records[0]
    fields = (header["pbch"], header["payload"], header["agg_level"], header["first_cce"],
              header["index"], header["rnti_list"])
    if fields != (1, 32, 8, 0, 0, 0):
        return False, f"PBCH header fields {fields}"
    return ok, detail


def check_pbch_rules(model):
    errors = []
    job = pbch_job(7004, 4, 8)

    # Fewer than 8 CCEs: INVALID, nothing decoded
    short = dict(job, llr=job["llr"][:856])
    records, counters, _ = model.run_job(model.write_job("pbch_short", short))
    if [r["status"] for r in records] != [INVALID] or counters["decoded"] != 0 \
            or counters["invalid"] != 1:
        errors.append("short stream is not one INVALID record")

    # 856 LLRs stream as 107 beats, 856 // 108 = 7 CCEs; 857 give 108 beats
    padded = dict(job, llr=job["llr"][:857])
    records, counters, _ = model.run_job(model.write_job("pbch_padded", padded))
    if counters["cce"] != 8 or records[0]["status"] == INVALID:
        errors.append("857 LLRs do not load 8 CCEs")

    # START refused: descriptors queued, or list size out of range
    queued = dict(job, desc=[(0, 8, 40, 0)], truth=[(0, "any")])
    _, _, status = model.run_job(model.write_job("pbch_queued", queued))
    if status != REFUSED_EXIT:
        errors.append("PBCH with a queued descriptor is not refused")
    for list_size, l_max in ((0, 8), (9, 8), (3, 2)):
        _, _, status = model.run_job(model.write_job("pbch_list", dict(job, list_size=list_size)),
                                     l_max)
        if status != REFUSED_EXIT:
            errors.append(f"list size {list_size} with L_MAX {l_max} is not refused")
    return not errors, "; ".join(errors)


def check_committed_cases(model, tally):
    cases = sorted((ROOT / "dv" / "tests" / "cases").glob("*.job"))
    if not cases:
        print("SKIP committed_cases: none in dv/tests/cases", flush=True)
        return
    for path in cases:
        tally.guarded(f"case_{path.stem}", lambda path=path: check_job_file(model, path))


# ----------------------------------------------------------------------------
# Checks: search scan against an independent reading of section 7
# ----------------------------------------------------------------------------

def expected_scan(job, cce_count):
    """Record order and plain header fields per sections 7.1 to 7.3."""
    table = hfs_nr.rnti_table(job)
    descs = job["desc"]

    def list_has_enabled(rnti_list):
        return any(table[8 * rnti_list + e][1] for e in range(8))

    def valid(desc):
        first_cce, level, A, rnti_list = desc
        return (level in AGG_LEVELS and 12 <= A <= 140 and first_cce + level <= cce_count
                and A + 24 <= CCE_SOFT_BITS * level and list_has_enabled(rnti_list))

    valid_flags = [valid(d) for d in descs]
    first = list(range(len(descs)))
    for i, desc in enumerate(descs):
        for j in range(i):
            if valid_flags[i] and valid_flags[j] and descs[j][:3] == desc[:3]:
                first[i] = first[j]
                break

    order, decoded, covered = [], 0, set()
    counters = {"decoded": 0, "duplicate": 0, "skipped": 0, "invalid": 0}
    for i, desc in enumerate(descs):
        if not valid_flags[i]:
            order.append((i, "invalid", i))
            counters["invalid"] += 1
        elif first[i] != i:
            if i not in covered:
                order.append((i, "skipped", i))
                counters["skipped"] += 1
        elif decoded < job["budget"]:
            decoded += 1
            counters["decoded"] += 1
            members = [m for m in range(i, len(descs)) if valid_flags[m] and first[m] == i]
            for m in members:
                order.append((m, "decoded", i))
                covered.add(m)
            counters["duplicate"] += len(members) - 1
        else:
            order.append((i, "skipped", i))
            counters["skipped"] += 1
    return order, counters


def scan_job(rng, seed):
    """Random queue: invalid fields, shared keys, budgets, stream lengths."""
    llr_count = int(rng.choice([0, 100, 863, 864, 1079, 1080, 2000, 3455, 3456, 3457, 4000]))
    llr = noise_bits(llr_count, rng)
    rnti = []
    for entry in range(32):
        if rng.random() < 0.5:
            rnti.append((entry, int(rng.integers(0, 65536)), int(rng.random() < 0.7)))
    count = int(rng.integers(0, QUEUE_DEPTH + 1))
    keys = [(int(rng.integers(0, 32)), int(rng.choice(AGG_LEVELS)), int(rng.integers(12, 60)))
            for _ in range(6)]
    descs = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.5:
            first_cce, level, A = keys[int(rng.integers(0, len(keys)))]
        elif pick < 0.8:
            first_cce, level, A = (int(rng.integers(0, 32)), int(rng.choice(AGG_LEVELS)),
                                   int(rng.integers(12, 141)))
        else:
            first_cce, level, A = (int(rng.integers(0, 32)), int(rng.integers(0, 32)),
                                   int(rng.integers(0, 256)))
        descs.append((first_cce, level, A, int(rng.integers(0, 4))))
    budget = int(rng.choice([0, 1, 2, 5, 48, 63]))
    return {"comments": [f"scan check seed {seed}"], "mode": "pdcch",
            "list_size": int(rng.integers(1, 9)), "budget": budget, "rnti": rnti,
            "desc": descs, "truth": [(i, "any") for i in range(count)], "llr": llr}


def check_scan(model, jobs=60):
    rng = np.random.default_rng(7005)
    errors, records_seen = [], 0
    for number in range(jobs):
        job = scan_job(rng, number)
        path = model.write_job(f"scan_{number}", job)
        records, counters, status = model.run_job(path)
        if status:
            errors.append(f"job {number}: refused")
            continue
        beats = math.ceil(len(job["llr"]) / 8)
        cce_count = min(8 * beats // CCE_SOFT_BITS, CCE_DEPTH)
        order, expected_counters = expected_scan(job, cce_count)
        records_seen += len(records)
        if counters["cce"] != cce_count:
            errors.append(f"job {number}: CCE count {counters['cce']}, expected {cce_count}")
        for key, value in expected_counters.items():
            if counters[key] != value:
                errors.append(f"job {number}: counter {key} {counters[key]}, expected {value}")
        if len(records) != len(order):
            errors.append(f"job {number}: {len(records)} records, expected {len(order)}")
            continue

        table = hfs_nr.rnti_table(job)
        outcome_of = {}
        for record, (index, kind, first) in zip(records, order):
            desc = job["desc"][index]
            errors.extend(f"job {number}: {e}" for e in record_shape_errors(record))
            plain = (record["index"], record["first_member"], record["rnti_list"],
                     record["payload"], record["agg_level"], record["first_cce"], record["pbch"])
            wanted = (index, first, desc[3], desc[2] & 0xFF, desc[1] & 0x1F, desc[0] & 0x1F, 0)
            if plain != wanted:
                errors.append(f"job {number}: record of {index} has {plain}, expected {wanted}")
            status_ok = {"invalid": (INVALID,), "skipped": (SKIPPED,),
                         "decoded": (FOUND, NOT_FOUND)}[kind]
            if record["status"] not in status_ok:
                errors.append(f"job {number}: descriptor {index} status {record['status']}, "
                              f"expected {kind}")
            if record["status"] == FOUND:
                entry = 8 * desc[3] + record["rnti_entry"]
                if table[entry][1] != 1:
                    errors.append(f"job {number}: descriptor {index} reports a disabled entry")

            # Members of one list share one outcome
            if kind == "decoded":
                key = (first, desc[3])
                outcome = (record["status"], record["rnti_entry"], record["metric"],
                           tuple(record["bits"] or ()))
                if outcome_of.setdefault(key, outcome) != outcome:
                    errors.append(f"job {number}: members of {first} in list {desc[3]} differ")
    return not errors, f"{jobs} jobs, {records_seen} records" if not errors \
        else "; ".join(errors[:4])


# ----------------------------------------------------------------------------
# Checks: false alarms on noise
# ----------------------------------------------------------------------------

def poisson_allowance(mean, tail=FALSE_ALARM_TAIL):
    """Smallest k with P(X > k) < tail for X ~ Poisson(mean)."""
    k, term = 0, math.exp(-mean)
    cumulative = term
    while 1.0 - cumulative >= tail:
        k += 1
        term *= mean / k
        cumulative += term
    return k


def check_false_alarms(model, jobs=24):
    """Noise-only CORESETs, 48 hypotheses each, eight RNTIs in every list."""
    rng = np.random.default_rng(7006)
    alarms, hypotheses, expected = 0, 0, 0.0
    for number in range(jobs):
        list_size = (1, 2, 4, 8)[number % 4]
        es_n0 = (-2.0, 6.0, 20.0)[number % 3]
        llr = noise_bits(CCE_DEPTH * CCE_SOFT_BITS, rng, es_n0)
        rnti = [(entry, int(rng.integers(0, 65536)), 1) for entry in range(32)]
        descs = [(first, 1, int(rng.integers(12, 85)), first % 4) for first in range(32)]
        descs += [(2 * k, 2, int(rng.integers(12, 141)), k % 4) for k in range(16)]
        job = {"comments": ["noise only"], "mode": "pdcch", "list_size": list_size,
               "budget": 48, "rnti": rnti, "desc": descs,
               "truth": [(i, "absent") for i in range(len(descs))], "llr": llr}
        records, counters, _ = model.run_job(model.write_job(f"noise_{number}", job))
        alarms += sum(1 for r in records if r["status"] == FOUND)
        hypotheses += counters["decoded"]
        expected += counters["decoded"] * list_size * 8 * 2.0 ** -24
    allowance = poisson_allowance(expected)
    detail = (f"{alarms} false alarms in {hypotheses} hypotheses, expected {expected:.4f}, "
              f"allowed {allowance}")
    return alarms <= allowance and hypotheses == jobs * 48, detail


# ----------------------------------------------------------------------------
# Checks: DPI wrappers
# ----------------------------------------------------------------------------

def load_dpi(path):
    lib = ctypes.CDLL(str(path))
    lib.hfs_model_load.argtypes = [ctypes.c_char_p]
    lib.hfs_model_beat.restype = ctypes.c_ulonglong
    return lib


def crc_row(exponent):
    """x^e mod g(x) of CRC24C, bit p the coefficient of x^p."""
    poly, row = 0x1B2B117, 1 << exponent
    for bit in range(exponent, 23, -1):
        if row >> bit & 1:
            row ^= poly << (bit - 24)
    return row


def dpi_beats(lib, handle, l_max=L_MAX):
    count = lib.hfs_model_run(handle, l_max)
    return [(lib.hfs_model_beat(handle, j), bool(lib.hfs_model_beat_last(handle, j)))
            for j in range(max(count, 0))], count


def check_dpi_jobs(model, lib):
    """Loaded and hand-built jobs give the CLI's record stream, and the
    getters return what the file holds."""
    errors = []
    job = dci_job(13, 8, "full")
    path = model.write_job("dpi_job", job)
    cli = subprocess.run([model.cli, str(path)], capture_output=True, text=True, check=True)
    cli_beats = [(int(line.split()[0], 16), line.endswith(" L")) for line in cli.stdout.splitlines()]

    handle = lib.hfs_model_load(str(path).encode())
    beats, _ = dpi_beats(lib, handle)
    if beats != cli_beats:
        errors.append("loaded job differs from the CLI")
    if (lib.hfs_model_mode(handle), lib.hfs_model_list_size(handle),
            lib.hfs_model_budget(handle)) != (0, 8, 48):
        errors.append("configuration getters")
    table = hfs_nr.rnti_table(job)
    for entry in range(32):
        value, enable = table[entry]
        if lib.hfs_model_rnti(handle, entry) != value | enable << 16:
            errors.append(f"rnti getter entry {entry}")
    words = [d[0] | d[1] << 8 | d[2] << 16 | d[3] << 24 for d in job["desc"]]
    if lib.hfs_model_desc_count(handle) != len(words) or \
            [lib.hfs_model_desc(handle, i) for i in range(len(words))] != words:
        errors.append("descriptor getters")
    llr = [int(v) for v in job["llr"]]
    if lib.hfs_model_llr_count(handle) != len(llr) or \
            [lib.hfs_model_llr(handle, i) for i in range(len(llr))] != llr:
        errors.append("LLR getters")
    kinds = {"found": 1, "absent": 2, "any": 3}
    for truth in job["truth"]:
        index = truth[0]
        if lib.hfs_model_truth_kind(handle, index) != kinds[truth[1]]:
            errors.append(f"truth kind {index}")
        if truth[1] == "found":
            bits = [lib.hfs_model_truth_bit(handle, index, b) for b in range(len(truth[3]))]
            if lib.hfs_model_truth_rnti(handle, index) != truth[2] or bits != list(truth[3]):
                errors.append(f"truth {index}")

    # Same job through the setters
    built = lib.hfs_model_new()
    lib.hfs_model_set_cfg(built, 0, 8, 48)
    for entry in range(32):
        lib.hfs_model_set_rnti(built, entry, *table[entry])
    for word in words:
        lib.hfs_model_push_desc(built, word)
    for value in llr:
        lib.hfs_model_push_llr(built, value)
    beats, _ = dpi_beats(lib, built)
    if beats != cli_beats:
        errors.append("hand-built job differs from the CLI")
    counters = [lib.hfs_model_cnt(built, which) for which in range(4)]
    if counters[0] != len({d[:3] for d in job["desc"]}) or counters[2:] != [0, 0]:
        errors.append(f"counters {counters}")
    records = parse_records(beats)
    if lib.hfs_model_record_count(built) != len(records):
        errors.append("record count")

    # Refused configuration
    lib.hfs_model_set_cfg(built, 0, 8, 48)
    if lib.hfs_model_run(built, 4) != -1:
        errors.append("list size 8 with L_MAX 4 is not refused")
    lib.hfs_model_free(built)
    lib.hfs_model_free(handle)
    return not errors, "; ".join(errors[:4]) if errors else f"{len(cli_beats)} beats"


def check_dpi_stages(model, lib):
    """Code, rate and decode stages reproduce the job's FOUND records."""
    errors, compared = [], 0
    job = dci_job(16, 4, 20.0)
    path = model.write_job("dpi_stages", job)
    records, _, _ = model.run_job(path)
    handle = lib.hfs_model_load(str(path).encode())
    table = hfs_nr.rnti_table(job)

    def entries(rnti_list):
        return sum(1 << e for e in range(8 * rnti_list, 8 * rnti_list + 8) if table[e][1])

    for record in records:
        if record["status"] != FOUND:
            continue
        first_cce, level, A, rnti_list = job["desc"][record["index"]]
        E = CCE_SOFT_BITS * level
        n_log2 = lib.hfs_model_code(A, E, 0)
        code = model.code(A, E)
        N = 1 << n_log2
        frozen = [lib.hfs_model_code_frozen(pos) for pos in range(N)]
        if n_log2 != code["n_log2"] or lib.hfs_model_code_rm_mode() != code["rm_mode"] \
                or [p for p in range(N) if not frozen[p]] != code["info"] \
                or [lib.hfs_model_code_pi(k) for k in range(A + 24)] != code["pi"] \
                or lib.hfs_model_code_crc_init() != code["crc_init"]:
            errors.append(f"code getters for descriptor {record['index']}")

        # Rate recovery against the stimulus's own (float, then saturated)
        lib.hfs_model_rate(handle, first_cce, level, A, 0)
        lam = [lib.hfs_model_rate_llr(pos) for pos in range(N)]
        soft = job["llr"][first_cce * CCE_SOFT_BITS:first_cce * CCE_SOFT_BITS + E]
        reference = hfs_nr.rate_recover(soft, A + 24, N)
        reference = np.clip(np.where(reference >= hfs_nr.SHORTENED_LLR, 127, reference),
                            -127, 127)
        if [int(v) for v in reference] != lam:
            errors.append(f"rate recovery of descriptor {record['index']}")

        members = [d for d in job["desc"] if d[:3] == (first_cce, level, A)]
        rnti_set = 0
        for member in members:
            rnti_set |= entries(member[3])
        for pos in range(N):
            lib.hfs_model_chan_set(pos, lam[pos])
        lib.hfs_model_decode(handle, job["list_size"], ctypes.c_int32(rnti_set - (1 << 32)
                             if rnti_set >= 1 << 31 else rnti_set), 0)
        best = None
        for lane in range(job["list_size"]):
            mask = lib.hfs_model_out_mask(lane) & 0xFFFFFFFF
            if lib.hfs_model_out_live(lane) and mask & entries(rnti_list):
                metric = lib.hfs_model_out_metric(lane)
                if best is None or metric < best[0]:
                    best = (metric, lane)
        if best is None or lib.hfs_model_out_stopped():
            errors.append(f"stage decode of descriptor {record['index']} finds nothing")
            continue
        bits = [lib.hfs_model_out_bit(best[1], i) for i in range(A)]
        if best[0] != record["metric"] or bits != record["bits"]:
            errors.append(f"stage decode of descriptor {record['index']} differs")
        if lib.hfs_model_out_selections() < 1:
            errors.append("no selection counted")
        compared += 1

    for exponent in range(0, 200):
        if lib.hfs_model_crc_row(exponent) != crc_row(exponent):
            errors.append(f"crc row {exponent}")
            break
    lib.hfs_model_free(handle)
    if compared < 4:
        errors.append(f"only {compared} FOUND records compared")
    return not errors, "; ".join(errors[:4]) if errors else f"{compared} records"


# ----------------------------------------------------------------------------
# Unit checks in C
# ----------------------------------------------------------------------------

def run_unit(tally, binary):
    try:
        result = subprocess.run([str(binary)], capture_output=True, text=True, check=False,
                                timeout=600)
    except OSError as error:
        tally.record(False, "unit_checks", f"cannot run {binary}: {error}")
        return
    lines = [line for line in result.stdout.splitlines() if line.startswith(("PASS ", "FAIL "))]
    for line in lines:
        name, _, detail = line[5:].partition(": ")
        tally.record(line.startswith("PASS"), f"unit_{name}", detail)
    if not lines or (result.returncode != 0 and all(l.startswith("PASS") for l in lines)):
        tally.record(False, "unit_checks", f"exit {result.returncode}, {len(lines)} results")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cli", default=str(ROOT / "build" / "model" / "hfs_model_cli"))
    parser.add_argument("--unit", default=str(ROOT / "build" / "model" / "hfs_model_check"))
    parser.add_argument("--lib", default=str(ROOT / "build" / "model" / "libhfs_model.so"))
    parser.add_argument("--work", default=str(ROOT / "build" / "model" / "check"))
    args = parser.parse_args()

    tally = Tally()
    model = Model(args.cli, args.work)

    run_unit(tally, args.unit)

    tally.guarded("code_construction_vs_stimulus", lambda: check_code_construction(model))
    tally.guarded("repetition_sets_vs_py3gpp", lambda: check_repetition_sets(model))
    tally.guarded("switch_points", lambda: check_switch_points(model))

    for seed, list_size, style in [(11, 1, 8), (12, 2, 4), (13, 8, "full"), (14, 3, 1),
                                   (15, 8, 6.0), (16, 4, 20.0), (17, 1, 6.0), (18, 8, 2)]:
        tally.guarded(f"dci_job_seed{seed}_l{list_size}",
                      lambda s=seed, l=list_size, t=style: check_dci_job(model, s, l, t))
    for seed, list_size, style in [(21, 1, 8), (22, 8, "full"), (23, 2, 6.0), (24, 8, 0.0)]:
        tally.guarded(f"pbch_seed{seed}_l{list_size}",
                      lambda s=seed, l=list_size, t=style: check_pbch(model, s, l, t))
    tally.guarded("pbch_rules", lambda: check_pbch_rules(model))
    check_committed_cases(model, tally)

    tally.guarded("small_codes_n32_n64", lambda: check_small_codes(model))
    tally.guarded("fixed_and_float_clean", lambda: check_float_fixed_clean(model))
    tally.guarded("float_l1_vs_nrPolarDecode", lambda: check_float_against_sc(model))
    tally.guarded("scan_order_and_counters", lambda: check_scan(model))
    try:
        lib = load_dpi(args.lib)
    except OSError as error:
        tally.record(False, "dpi_wrappers", f"cannot load {args.lib}: {error}")
    else:
        tally.guarded("dpi_job_interface", lambda: check_dpi_jobs(model, lib))
        tally.guarded("dpi_stage_interface", lambda: check_dpi_stages(model, lib))
    tally.guarded("noise_false_alarms", lambda: check_false_alarms(model))

    print(f"{tally.passed} passed, {tally.failed} failed", flush=True)
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
