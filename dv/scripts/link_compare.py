#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# link_compare.py : bit-true against double-precision SCL, RTL against model
# ----------------------------------------------------------------------------
"""Judge the link-level frames written by gen_link.py.

Usage: python3 dv/scripts/link_compare.py --cli MODEL_CLI --sim TOP_SIM [--link build/link]
Exits non-zero when a point misses the gap limit, a count falls short or an
RTL run fails.
"""

import argparse
import concurrent.futures
import math
import pathlib
import re
import subprocess
import sys

import numpy as np

REPOSITORY = pathlib.Path(__file__).resolve().parents[2]

TARGET_BLER   = 1.0e-2
GAP_LIMIT_DB  = 0.2
LIST_SIZE     = 8
FRAMES_NEEDED = 2000
RTL_NEEDED    = 100
SIM_TIMEOUT   = 600
WORKERS       = 2


# ----------------------------------------------------------------------------
# Frame files
# ----------------------------------------------------------------------------

def read_index(folder):
    """index.txt rows grouped by (A, level), each list sorted by Es/N0."""
    points = {}
    for line in (folder / "index.txt").read_text(encoding="ascii").splitlines():
        if not line or line.startswith("#"):
            continue
        name, A, level, E, es_n0_db, frames, rnti, scale, size = line.split()
        row = {
            "file":   folder / name,
            "A":      int(A),
            "level":  int(level),
            "E":      int(E),
            "es_n0":  float(es_n0_db),
            "frames": int(frames),
            "rnti":   int(rnti, 16),
            "size":   int(size),
        }
        assert row["size"] == row["A"] + 5 * row["E"], f"{name}: record size"
        points.setdefault((row["A"], row["level"]), []).append(row)
    for rows in points.values():
        rows.sort(key=lambda row: row["es_n0"])
    return points


def load_frames(row):
    raw = np.fromfile(row["file"], dtype=np.uint8)
    raw = raw.reshape(row["frames"], row["size"])
    A, E = row["A"], row["E"]
    payloads = raw[:, :A]
    fixed = raw[:, A:A + E].copy().view(np.int8)
    double = raw[:, A + E:].copy().view("<f4")
    return payloads, fixed, double


# ----------------------------------------------------------------------------
# Model in batch mode
# ----------------------------------------------------------------------------

def batch_text(precision, A, E, rnti, soft):
    header = f"frame {precision} {A} {E} 0 {LIST_SIZE} {rnti:04x} soft {E}\n"
    if precision == "fixed":
        rows = (" ".join(map(str, frame.tolist())) for frame in soft)
    else:
        # repr of the widened float32 is exact, so no rounding enters here
        rows = (" ".join(map(repr, frame.astype(float).tolist())) for frame in soft)
    return "".join(header + row + "\n" for row in rows)


def run_batch(cli, text, frames):
    """One result per frame: (found, payload string, metric)."""
    done = subprocess.run([cli, "-batch", "-"], input=text, capture_output=True,
                          text=True, check=False)
    if done.returncode != 0:
        raise RuntimeError(f"{cli} -batch exited {done.returncode}: {done.stderr.strip()}")
    lines = done.stdout.splitlines()
    if len(lines) != frames:
        raise RuntimeError(f"{cli} -batch gave {len(lines)} results for {frames} frames")
    results = []
    for line in lines:
        _, found, metric, _, _, payload, _ = line.split()
        results.append((found == "1", payload, float(metric)))
    return results


def frame_errors(results, payloads):
    """Error flag per frame: not FOUND under the RNTI, or a wrong payload."""
    return [not found or payload != "".join(map(str, truth.tolist()))
            for (found, payload, _), truth in zip(results, payloads)]


def crossing(rows, errors):
    """Es/N0 at TARGET_BLER, log-linear between the two grid points around it."""
    bler = [e / row["frames"] for e, row in zip(errors, rows)]
    above = [i for i, value in enumerate(bler) if value >= TARGET_BLER]
    if not above:
        return None, "BLER below the target over the whole grid"
    i = above[-1]
    if i + 1 == len(rows):
        return None, "BLER above the target over the whole grid"
    if bler[i + 1] == 0.0:
        return None, f"no frame error at {rows[i + 1]['es_n0']:+.1f} dB to interpolate to"
    low, high = math.log10(bler[i]), math.log10(bler[i + 1])
    fraction = (math.log10(TARGET_BLER) - low) / (high - low)
    return rows[i]["es_n0"] + fraction * (rows[i + 1]["es_n0"] - rows[i]["es_n0"]), ""


# ----------------------------------------------------------------------------
# Job records
# ----------------------------------------------------------------------------

def model_records(cli, job):
    """Record stream of a job: list of (beats, header) per record."""
    done = subprocess.run([cli, str(job)], capture_output=True, text=True, check=False)
    if done.returncode != 0:
        raise RuntimeError(f"{cli} {job.name} exited {done.returncode}: {done.stderr.strip()}")
    records, beats = [], []
    for line in done.stdout.splitlines():
        tokens = line.split()
        beats.append(int(tokens[0], 16))
        if len(tokens) > 1:
            records.append(beats)
            beats = []
    return records


def record_result(beats):
    """(index, found, payload string, metric) of one record."""
    header = beats[0]
    A = (header >> 20) & 0xFF
    found = (header >> 6) & 0x3 == 0
    payload = ""
    if found:
        payload = "".join(str((beats[1 + i // 64] >> (i % 64)) & 1) for i in range(A))
    return header & 0x3F, found, payload, header >> 48


def run_sim(sim, job):
    """Passed flag, frames that differ from the model (None: all) and a note."""
    command = [str(sim), "+test=job_file", f"+JOB={job}", "+seed=1",
               "+verilator+rand+reset+2", "+verilator+seed+1", "+verilator+quiet"]
    try:
        done = subprocess.run(command, capture_output=True, text=True,
                              timeout=SIM_TIMEOUT, check=False)
    except subprocess.TimeoutExpired:
        return False, None, "timed out"
    log = done.stdout + done.stderr
    (job.parent / (job.stem + ".log")).write_text(log, encoding="ascii", errors="replace")
    lines = [line for line in log.splitlines() if not line.startswith("- ")]
    passed = done.returncode == 0 and bool(lines) and lines[-1] == "TEST PASSED"
    if re.search(rf"^PASS {re.escape(job.name)}: \d+ records \(\d+ beats\) equal the model$",
                 log, re.MULTILINE):
        return passed, set(), "" if passed else "records match, other checks fail"
    beats = [int(m) for m in re.findall(rf"FAIL @\d+ {re.escape(job.name)}: beat (\d+) is", log)]
    count = re.search(rf"FAIL @\d+ {re.escape(job.name)}: (\d+) record beats, model (\d+)", log)
    if count or not beats or len(beats) >= 8:
        return False, None, "records differ beyond what the log shows"
    return False, set(beats), "record beats differ"


# ----------------------------------------------------------------------------
# One point
# ----------------------------------------------------------------------------

def judge_point(arguments, key, rows, jobs, pool):
    A, level = key
    print(f"== A = {A}, level {level}, E = {rows[0]['E']}, RNTI {rows[0]['rnti']:04x}")
    failures = []
    errors = {"fixed": [], "double": []}
    fixed_results = {}

    # BLER of both precisions
    print("   Es/N0  frames  bit-true errors  BLER      double errors  BLER      differ")
    for row in rows:
        payloads, fixed, double = load_frames(row)
        texts = {
            "fixed":  batch_text("fixed", A, row["E"], row["rnti"], fixed),
            "double": batch_text("float", A, row["E"], row["rnti"], double),
        }
        futures = {name: pool.submit(run_batch, arguments.cli, text, row["frames"])
                   for name, text in texts.items()}
        results = {name: future.result() for name, future in futures.items()}
        flags = {name: frame_errors(results[name], payloads) for name in errors}
        for name in errors:
            errors[name].append(sum(flags[name]))
        differ = sum(a != b for a, b in zip(flags["fixed"], flags["double"]))
        fixed_results[row["es_n0"]] = results["fixed"]
        frames = row["frames"]
        print(f"  {row['es_n0']:+5.1f}  {frames:6d}  {errors['fixed'][-1]:15d}  "
              f"{errors['fixed'][-1] / frames:.2e}  {errors['double'][-1]:13d}  "
              f"{errors['double'][-1] / frames:.2e}  {differ:6d}")
        if frames < FRAMES_NEEDED:
            failures.append(f"{frames} frames at {row['es_n0']:+.1f} dB, {FRAMES_NEEDED} needed")

    at_target = {}
    for name in errors:
        at_target[name], reason = crossing(rows, errors[name])
        if at_target[name] is None:
            failures.append(f"{name}: {reason}")

    # RTL against the model on the job frames
    job_snr = None
    frames_checked = frames_matched = model_agree = runs_passed = found_records = 0
    sims = {job: pool.submit(run_sim, arguments.sim, job) for job in jobs}
    for job in jobs:
        sign, whole, tenth, number = re.search(r"_([mp])(\d\d)p(\d)_(\d\d)\.job$",
                                               job.name).groups()
        snr = (-1 if sign == "m" else 1) * (int(whole) + int(tenth) / 10)
        job_snr = snr
        first_frame = int(number) * (32 // level)
        records = model_records(arguments.cli, job)
        batch = fixed_results.get(snr)
        for beats in records:
            index, found, payload, metric = record_result(beats)
            found_records += found
            reference = batch[first_frame + index] if batch else None
            if reference and reference[0] == found and (not found or (
                    reference[1] == payload and reference[2] == metric)):
                model_agree += 1
        passed, differing, note = sims[job].result()
        runs_passed += passed
        frames_checked += len(records)
        if differing is not None:
            beat_owner = [i for i, beats in enumerate(records) for _ in beats]
            bad = {beat_owner[b] for b in differing if b < len(beat_owner)}
            frames_matched += len(records) - len(bad)
        if not passed:
            failures.append(f"RTL {job.name}: {note}, see {job.stem}.log")
    if frames_checked < RTL_NEEDED:
        failures.append(f"{frames_checked} frames run at the RTL, {RTL_NEEDED} needed")
    if frames_matched != frames_checked:
        failures.append(f"RTL matches the model on {frames_matched} of {frames_checked} frames")
    if model_agree != frames_checked:
        failures.append(f"job records equal the batch decode on {model_agree} of "
                        f"{frames_checked} frames")

    gap = None
    if None not in at_target.values():
        gap = at_target["fixed"] - at_target["double"]
        if abs(gap) > GAP_LIMIT_DB:
            failures.append(f"gap {gap:+.3f} dB beyond {GAP_LIMIT_DB} dB")

    def shown(value):
        return "none" if value is None else f"{value:+.3f} dB"

    print(f"  Es/N0 at BLER {TARGET_BLER:g}: bit-true {shown(at_target['fixed'])}, "
          f"double {shown(at_target['double'])}, gap {shown(gap)}, "
          f"{'PASS' if gap is not None and abs(gap) <= GAP_LIMIT_DB else 'FAIL'} "
          f"against {GAP_LIMIT_DB} dB")
    print(f"  frames: {min(row['frames'] for row in rows)} per Es/N0 over {len(rows)} points "
          f"in each precision")
    print(f"  RTL: {frames_matched} of {frames_checked} frames at {shown(job_snr)} match the "
          f"model ({runs_passed} of {len(jobs)} runs passed, {found_records} FOUND and "
          f"{frames_checked - found_records} NOT_FOUND), job records equal the batch decode "
          f"on {model_agree}")
    for failure in failures:
        print(f"  FAIL {failure}")
    return not failures, frames_matched, frames_checked


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cli", type=pathlib.Path, required=True, help="hfs_model_cli")
    parser.add_argument("--sim", type=pathlib.Path, required=True, help="top-level bench")
    parser.add_argument("--link", type=pathlib.Path, default=REPOSITORY / "build" / "link")
    arguments = parser.parse_args()

    points = read_index(arguments.link)
    all_jobs = sorted((arguments.link / "jobs").glob("*.job"))
    passed_points = matched = checked = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=WORKERS) as pool:
        for key, rows in sorted(points.items()):
            A, level = key
            jobs = [job for job in all_jobs if job.name.startswith(f"a{A:03d}_al{level:02d}_")]
            ok, point_matched, point_checked = judge_point(arguments, key, rows, jobs, pool)
            passed_points += ok
            matched += point_matched
            checked += point_checked

    ok = passed_points == len(points) == 3
    print(f"link: {passed_points} of {len(points)} points pass, RTL matches the model on "
          f"{matched} of {checked} frames")
    print("LINK PASSED" if ok else "LINK FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
