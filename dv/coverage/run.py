#!/usr/bin/env python3
import argparse
import fnmatch
import os
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv/coverage"
WORK = ROOT / "build/cov"
# the top-level suite and the unit testbenches run side by side, each stream one suite after another; the
# traceback testbench follows the array testbench, whose cells it shares through the compiler cache
STREAMS = [["tests"], ["array", "tb"], ["lane", "rdma", "wr"], ["map", "map_seed", "map_sort", "map_chain", "map_pick"]]
SUITES = [suite for stream in STREAMS for suite in stream]
SUMMARY = ("PASS", "FAIL", "XFAIL", "XPASS", "ERROR", "known issues")
EXCLUSIONS = HERE / "exclusions.tsv"
COVER_POINTS = HERE / "cover_points.tsv"
GOAL = 90.0


def load_table(path):
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    header = lines[0].split("\t")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(header):
            raise SystemExit(f"{path.name}:{number}: expected {len(header)} fields, found {len(fields)}")
        rows.append(dict(zip(header, fields)))
    return rows


def parse_key(key):
    # fields are separated by \x01, and each name is separated from its value by \x02
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = defaultdict(int)
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = parse_key(key)
        source = Path(fields["f"])
        if source.is_absolute():
            try:
                source = source.relative_to(ROOT)
            except ValueError:
                pass
        # instances of one module share their points, a point is hit when any instance hits it
        ident = (str(source), int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[ident] += int(count)
    return points


def excluded_lines(rule, source_lines):
    # a region is "*", "line TEXT" or "from TEXT to TEXT", anchored on text so that edits above it do not move it
    region = rule["region"]
    if region == "*":
        return None
    if region.startswith("line "):
        text = region[len("line "):]
        found = {number for number, line in enumerate(source_lines, start=1) if text in line}
        if not found:
            raise LookupError(f"no line contains {text!r}")
        return found
    if region.startswith("from ") and " to " in region:
        first, last = region[len("from "):].split(" to ", 1)
        found = set()
        start = None
        for number, line in enumerate(source_lines, start=1):
            if start is None and first in line:
                start = number
            if start is not None and last in line and number >= start:
                found.update(range(start, number + 1))
                start = None
        if not found:
            raise LookupError(f"no region from {first!r} to {last!r}")
        return found
    raise LookupError(f"unknown region {region!r}")


def apply_exclusions(points, rules):
    kept = {}
    dropped = defaultdict(int)
    problems = []
    sources = {ident[0] for ident in points}
    cache = {}
    for rule in rules:
        if not rule["reason"].strip():
            problems.append(f"exclusion {rule['file']} {rule['region']} has no reason")
        if not any(fnmatch.fnmatch(source, rule["file"]) for source in sources):
            problems.append(f"exclusion {rule['file']} {rule['region']} matches no file with coverage points")
    for ident, count in points.items():
        source, line = ident[0], ident[1]
        hit = None
        for rule in rules:
            if not fnmatch.fnmatch(source, rule["file"]):
                continue
            key = (source, rule["region"])
            if key not in cache:
                try:
                    cache[key] = excluded_lines(rule, (ROOT / source).read_text().splitlines())
                except LookupError as error:
                    cache[key] = set()
                    problems.append(f"exclusion {rule['file']} {rule['region']}: {error} in {source}")
            lines = cache[key]
            if lines is None or line in lines:
                hit = rule
                break
        if hit:
            dropped[(hit["file"], hit["region"])] += 1
        else:
            kept[ident] = count
    return kept, dropped, sorted(set(problems))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--no-run", action="store_true", help="report on the data of the last run")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="build jobs and shards per stream")
    parser.add_argument("--python", default=sys.executable)
    args = parser.parse_args()
    failures = []

    if not args.no_run:
        WORK.mkdir(parents=True, exist_ok=True)
        started = time.monotonic()
        runs = []
        for number, stream in enumerate(STREAMS):
            log = WORK / f"stream{number}.log"
            command = [args.python, str(ROOT / "dv/run.py"), "--coverage", "-j", str(args.jobs)] + stream
            runs.append((stream, log, subprocess.Popen(command, cwd=ROOT, stdout=open(log, "w"),
                                                       stderr=subprocess.STDOUT)))
        for stream, log, process in runs:
            status = process.wait()
            for line in log.read_text(errors="replace").splitlines():
                if line.startswith(SUMMARY) or line.endswith("skipped"):
                    print(line)
            if status:
                failures.append(f"dv/run.py --coverage {' '.join(stream)} returned {status}, see {log}")
        print(f"coverage run took {(time.monotonic() - started) / 60:.1f} minutes")

    # the shards of a suite each write their own file
    files = []
    for suite in SUITES:
        found = sorted((WORK / suite).glob("coverage*.dat"))
        if found:
            files += found
        else:
            failures.append(f"{suite} wrote no coverage data in {WORK / suite}")
    if not files:
        print("\n".join(failures))
        return 1

    merged = WORK / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(WORK / "coverage.info"), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(WORK / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    points = read_points(merged)
    user = {ident: count for ident, count in points.items() if ident[3] == "user"}
    code = {ident: count for ident, count in points.items() if ident[3] in ("line", "branch")}
    kept, dropped, problems = apply_exclusions(code, load_table(EXCLUSIONS))
    failures += problems

    # lines are the block points, branches every arm of an if or case
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(list)
    for ident, count in kept.items():
        row = per_file[ident[0]]
        offset = 0 if ident[3] == "line" else 2
        row[offset] += count > 0
        row[offset + 1] += 1
        if not count:
            missed[ident[0]].append((ident[1], ident[4]))

    print(f"\n{'file':<34} {'lines':>13} {'branches':>13} {'total':>8}")
    totals = [0, 0, 0, 0]
    order = sorted(per_file, key=lambda name: percent(per_file[name][0] + per_file[name][2],
                                                      per_file[name][1] + per_file[name][3]))
    for name in order:
        line_hit, line_all, branch_hit, branch_all = per_file[name]
        totals = [total + value for total, value in zip(totals, per_file[name])]
        print(f"{name:<34} {line_hit:>5}/{line_all:<5} {branch_hit:>5}/{branch_all:<5} "
              f"{percent(line_hit + branch_hit, line_all + branch_all):7.1f}%")
    line_hit, line_all, branch_hit, branch_all = totals
    total = percent(line_hit + branch_hit, line_all + branch_all)
    print(f"{'total':<34} {line_hit:>5}/{line_all:<5} {branch_hit:>5}/{branch_all:<5} {total:7.1f}%")
    print(f"lines {percent(line_hit, line_all):.1f}%, branches {percent(branch_hit, branch_all):.1f}%")
    for (pattern, region), count in sorted(dropped.items()):
        print(f"excluded {count:5} points: {pattern} {region}")

    with open(WORK / "missed.txt", "w") as listing:
        for name in order:
            for line, kind in sorted(missed[name]):
                listing.write(f"{name}:{line}: {kind}\n")

    if total < GOAL:
        failures.append(f"line and branch coverage {total:.1f}% is below {GOAL:.0f}%")

    # cover points of the test plan
    counts = defaultdict(int)
    for ident, count in user.items():
        counts[(Path(ident[0]).name, ident[4])] += count
    print()
    for row in load_table(COVER_POINTS):
        count = counts.get((row["checker"], row["point"]))
        if count is None:
            failures.append(f"cover point {row['point']} is not in {row['checker']}")
            continue
        print(f"{'HIT' if count else 'MISSED':<7} {row['point']:<24} {count}")
        if not count:
            failures.append(f"cover point {row['point']} was never hit")

    print(f"\nuncovered points are listed in {WORK / 'missed.txt'}, annotated sources in {WORK / 'annotated'}")
    if failures:
        print("\n".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    os.chdir(ROOT)
    sys.exit(main())
