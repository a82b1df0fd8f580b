#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"
WORK = ROOT / "build/mutants"
COPIED = ["rtl", "dv", "Makefile"]

# exit codes of dv/run.py
TEST_FAILED = 1
BUILD_FAILED = 2
NO_RESULTS = 3


def load_rows(path):
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, copy):
    path = copy / row["file"]
    if not path.exists():
        return "line gone"
    text = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(text) or text[number - 1].strip() != row["old"]:
        # a line that only moved is still the drawn line, as long as its text is unique in the file
        matches = [index + 1 for index, line in enumerate(text) if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    indent = text[number - 1][: len(text[number - 1]) - len(text[number - 1].lstrip())]
    text[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(text))
    return None


def run(row, python, build_jobs):
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / name)
    problem = apply(row, copy)
    if problem:
        return problem
    command = [python, "dv/run.py", row["suite"], "-j", str(build_jobs)]
    if row["test"]:
        command += ["--testcase", row["test"]]
    environment = dict(os.environ, CCACHE_DIR=str(ROOT / "build" / "ccache"), CCACHE_BASEDIR=str(copy))
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True, env=environment)
    (copy / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode == TEST_FAILED:
        return "killed"
    if result.returncode == 0:
        return "survived"
    if result.returncode == BUILD_FAILED:
        return "build error"
    if result.returncode == NO_RESULTS:
        return "no result, time-out or crash"
    return f"run error {result.returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--suites", default="", help="comma-separated suites whose rows run")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("-j", "--jobs", type=int, default=1, help="mutants run side by side")
    args = parser.parse_args()

    rows = load_rows(TABLE)
    waived = {row["id"]: row["reason"] for row in load_rows(WAIVERS)}
    equivalent = {row["id"]: row["reason"] for row in load_rows(EQUIVALENT)}
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.suites:
        rows = [row for row in rows if row["suite"] in args.suites.split(",")]
    if not rows:
        print("no mutant rows selected")
        return 1
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        build_jobs = max(1, (os.cpu_count() or 2) // args.jobs)
        futures = {pool.submit(run, row, args.python, build_jobs): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcomes[row["id"]] = future.result()
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['suite']}\t{outcomes[row['id']]}", flush=True)
    survivors = [name for name, outcome in outcomes.items()
                 if outcome != "killed" and name not in waived and name not in equivalent]
    for name in sorted(set(outcomes) & set(equivalent)):
        print(f"{name}\tproved equivalent: {equivalent[name]}")
    for name in sorted(set(outcomes) & set(waived)):
        print(f"{name}\twaived: {waived[name]}")
    print(f"{len(rows) - len(survivors)} of {len(rows)} killed, proved equivalent or waived")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
