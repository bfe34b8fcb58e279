#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# coverage_report.py : merges Verilator coverage and reports the RTL figures
# ----------------------------------------------------------------------------
"""Merge the coverage data of the runs and report it per RTL file.

Verilator's line coverage gives one point per statement block and one per
arm of every if, case and ?:, so the figure counts lines and branches
together. A point counts as hit when any instance of its module hit it. The
cover points are the cover property statements of the cover checker.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

PASS_LINE = re.compile(r"^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$")
RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property", re.MULTILINE)
LINE_TYPES = ("line", "branch")


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

def test_passed(log):
    """Same rule as make test: the last line that Verilator did not add."""
    if not log.is_file():
        return False
    lines = [line for line in log.read_text(errors="replace").splitlines()
             if not line.startswith("- ")]
    return bool(lines) and bool(PASS_LINE.match(lines[-1]))


def merge(build, data_files):
    """One merged file per bench, and one over every bench for the annotation."""
    benches = collections.defaultdict(list)
    for path in data_files:
        benches[path.parent].append(path)
    merged = []
    for folder, paths in sorted(benches.items()):
        merged.append(folder / "merged.dat")
        subprocess.run(["verilator_coverage", "--write", str(merged[-1])]
                       + [str(path) for path in paths], check=True)
    everything = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(everything)]
                   + [str(path) for path in merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    str(everything)], check=True, stdout=subprocess.DEVNULL)
    return merged


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def read_points(merged_files):
    """Points keyed by source position, with the counts of every instance summed.

    The n field of a point numbers the points of one module build, so it
    differs between benches. Points of one kind on one line are told apart by
    their order in n within each bench instead.
    """
    points = collections.Counter()
    for merged in merged_files:
        rows = collections.defaultdict(list)
        for text in merged.read_text(errors="replace").splitlines():
            if not text.startswith("C '"):
                continue
            body, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
            place = (fields["f"], int(fields["l"]), fields.get("t", ""), fields.get("o", ""))
            rows[(fields.get("page", ""), fields.get("h", ""), place)].append(
                (int(fields.get("n", 0)), int(count)))
        for (_page, _hierarchy, place), found in rows.items():
            for rank, (_number, count) in enumerate(sorted(found)):
                points[(*place, rank)] += count
    return points


def read_exclusions(path):
    """Rows of file | point kind | line text | reason, the text without indentation."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        # The line text may hold " | " itself, so the outer fields are split off.
        parts = text.split(" | ")
        fields = [part.strip() for part in parts[:2]]
        fields += [" | ".join(parts[2:-1]).strip(), parts[-1].strip()]
        if len(parts) < 4 or not all(fields):
            sys.exit(f"{path}:{number}: expected <file> | <kind> | <line text> | <reason>")
        rows.append((number, *fields))
    return rows


def matching_lines(lines, text):
    """Numbers of the lines equal to text. A text that recurs in the file is
    given as "<line before> \\ <line>", which keeps the lines after that line."""
    before, _, line_text = text.rpartition(" \\ ")
    stripped = [line.strip() for line in lines]
    return {index for index, line in enumerate(stripped, 1)
            if line == line_text and (not before or (index > 1 and stripped[index - 2] == before))}


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def line_ranges(numbers):
    ranges = []
    for number in sorted(numbers):
        if ranges and number <= ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(f"{low}" if low == high else f"{low}-{high}" for low, high in ranges)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--checker", required=True, type=pathlib.Path)
    parser.add_argument("--skip", action="append", default=[])
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    failures = []

    # Runs and merge
    data_files = []
    for test in args.tests:
        log = args.build / f"{test}.log"
        data = args.build / f"{test}.dat"
        if not test_passed(log):
            failures.append(f"run {test} failed, see {log}")
        if data.is_file():
            data_files.append(data)
        else:
            failures.append(f"run {test} wrote no coverage data")
    if not data_files:
        print("coverage: no coverage data")
        return 1
    points = read_points(merge(args.build, data_files))

    # Line and branch points of the hand-written RTL
    rtl = {key: count for key, count in points.items()
           if RTL_FILE.match(key[0]) and key[2] in LINE_TYPES and key[0] not in args.skip}
    excluded = set()
    for number, file, kind, text, _reason in read_exclusions(args.exclusions):
        source = pathlib.Path(file)
        lines = source.read_text().splitlines() if source.is_file() else []
        matches = matching_lines(lines, text)
        keys = {key for key in rtl if key[0] == file and key[1] in matches
                and kind in ("*", key[3])}
        if not keys:
            failures.append(f"exclusion {args.exclusions}:{number} matches no point ({file})")
        for key in keys:
            if rtl[key]:
                failures.append(f"exclusion {args.exclusions}:{number} is hit {rtl[key]} times "
                                f"at {file}:{key[1]}")
        excluded |= keys

    files = sorted(path.as_posix() for path in pathlib.Path("rtl").glob("*.sv")
                   if path.as_posix() not in args.skip)
    print(f"{'File':<32} {'Hit':>6} {'Points':>6} {'Excl':>5} {'Cover':>7}")
    total_hit = 0
    total_points = 0
    missed = collections.defaultdict(set)
    for file in files:
        keys = [key for key in rtl if key[0] == file and key not in excluded]
        excl = sum(1 for key in excluded if key[0] == file)
        # Continuous assignments and instances carry no line points.
        if not keys and not excl:
            if re.search(r"\balways(_ff|_comb|_latch)?\b", pathlib.Path(file).read_text()):
                failures.append(f"{file} has always blocks but no run reached them")
            else:
                print(f"{file:<32} {'-':>6} {'-':>6} {'-':>5} {'no points':>7}")
            continue
        hit = sum(1 for key in keys if rtl[key])
        total_hit += hit
        total_points += len(keys)
        missed[file] = {key[1] for key in keys if not rtl[key]}
        share = 100.0 * hit / len(keys) if keys else 100.0
        print(f"{file:<32} {hit:>6} {len(keys):>6} {excl:>5} {share:>6.1f}%")
    total = 100.0 * total_hit / total_points if total_points else 0.0
    print(f"{'Total (lines and branches)':<32} {total_hit:>6} {total_points:>6} "
          f"{len(excluded):>5} {total:>6.1f}%")
    if total < args.minimum:
        failures.append(f"line and branch coverage {total:.1f}% is below {args.minimum:g}%")

    # Missed lines, grouped
    with open(args.build / "missed.txt", "w") as report:
        for file in sorted(file for file in missed if missed[file]):
            report.write(f"{file}: {line_ranges(missed[file])}\n")
        for file in sorted(missed):
            lines = pathlib.Path(file).read_text().splitlines()
            for key in sorted(key for key in rtl if key[0] == file and not rtl[key]
                              and key not in excluded):
                report.write(f"{file}:{key[1]}: {key[3]}: {lines[key[1] - 1].strip()}\n")
    print(f"Missed lines per file: {args.build / 'missed.txt'}, "
          f"annotated sources: {args.build / 'annotated'}")

    # Cover points of the test plan
    names = COVER_LABEL.findall(args.checker.read_text())
    counts = collections.Counter()
    for key, count in points.items():
        if key[0] == args.checker.as_posix() and key[2] == "user":
            counts[key[3]] += count
    print(f"\n{'Cover point':<32} {'Hits':>10}")
    for name in names:
        print(f"{name:<32} {counts[name]:>10}")
        if not counts[name]:
            failures.append(f"cover point {name} missed")

    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage: " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
