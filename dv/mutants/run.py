#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib.util
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"
OPEN = ROOT / "dv/mutants/open.tsv"
WORK = ROOT / "build/mutants"
COPIED = ["rtl", "dv", "Makefile"]
MOVE_LIMIT = 20
KILLED = "killed"
SURVIVED = "survived"

# exit codes of dv/run.py
TEST_FAILED = 1
BUILD_FAILED = 2
NO_RESULTS = 3


def load_module(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


COVERAGE_SUITES = set(load_module("coverage_run", ROOT / "dv/coverage/run.py").SUITES)


def load_rows(path):
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def suite_config(suite):
    if suite == "tests":
        path = ROOT / "dv/tests/config.py"
    elif suite.startswith("tests_"):
        path = ROOT / "dv/tests/builds" / suite[len("tests_"):] / "config.py"
    else:
        path = ROOT / "dv/units" / suite / "config.py"
    return load_module(f"config_{suite}", path) if path.is_file() else None


def check_row(row, configs):
    config = configs.get(row["suite"])
    if config is None:
        return f"no suite {row['suite']}"
    # a reduced top lists the tests that were checked on it, the rest need the default top
    checked = getattr(config, "TESTCASES", None)
    if row["test"] and checked is not None and row["test"] not in checked:
        return f"{row['test']} is not listed in the TESTCASES of {row['suite']}"
    if row["test"] in getattr(config, "KNOWN_FAIL", []):
        return f"{row['test']} is a known failure"
    return None


def apply(row, copy):
    path = copy / row["file"]
    if not path.exists():
        return "line gone"
    text = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(text) or text[number - 1].strip() != row["old"]:
        # a line that only moved is still the drawn line when its text is unique in the file, or when one
        # copy of the text lies clearly nearest to the drawn line number
        matches = sorted((abs(index + 1 - number), index + 1) for index, line in enumerate(text)
                         if line.strip() == row["old"])
        if not matches:
            return "line gone"
        if len(matches) > 1 and (matches[0][0] > MOVE_LIMIT or matches[1][0] <= 2 * matches[0][0]):
            return "line gone"
        number = matches[0][1]
    indent = text[number - 1][: len(text[number - 1]) - len(text[number - 1].lstrip())]
    text[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(text))
    return None


def run(name, suite, tests, row, python, build_jobs):
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / item)
    if row:
        problem = apply(row, copy)
        if problem:
            return problem, 0.0
    command = [python, "dv/run.py", suite, "-j", str(build_jobs)]
    if suite in COVERAGE_SUITES:
        command.append("--coverage")
    for test in tests:
        command += ["--testcase", test]

    # every copy compiles through one cache, and paths below the copy are hashed as relative paths
    environment = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build/ccache")),
                       CCACHE_BASEDIR=str(copy))
    started = time.monotonic()
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True, env=environment)
    elapsed = time.monotonic() - started
    (copy / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode == TEST_FAILED:
        return KILLED, elapsed
    if result.returncode == 0:
        return SURVIVED, elapsed
    if result.returncode == BUILD_FAILED:
        return "build error", elapsed
    if result.returncode == NO_RESULTS:
        return "no result, time-out or crash", elapsed
    return f"run error {result.returncode}", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--suites", default="", help="comma-separated suites whose rows run")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="simulator builds and runs side by side")
    args = parser.parse_args()

    rows = load_rows(TABLE)
    waived = {row["id"]: row["reason"] for row in load_rows(WAIVERS)}
    equivalent = {row["id"]: row["reason"] for row in load_rows(EQUIVALENT)}
    # survivors that are neither killed nor proved yet, listed as known issues
    unresolved = {row["id"]: row["reason"] for row in load_rows(OPEN)}
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.suites:
        rows = [row for row in rows if row["suite"] in args.suites.split(",")]
    if not rows:
        print("no mutant rows selected")
        return 1

    configs = {suite: suite_config(suite) for suite in {row["suite"] for row in rows}}
    outcomes = {}
    for row in rows:
        problem = check_row(row, configs)
        if problem:
            outcomes[row["id"]] = problem
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['suite']}\t{problem}", flush=True)
    rows = [row for row in rows if row["id"] not in outcomes]

    # each suite first runs its rows' tests on the unchanged RTL, which fills the compiler cache for the
    # mutant builds and shows that a failing test is down to the mutant
    suites = {}
    for row in rows:
        tests = suites.setdefault(row["suite"], [])
        if row["test"] and row["test"] not in tests:
            tests.append(row["test"])

    # suites that make coverage also builds are built here with coverage too, so that their objects come
    # from its cache, and they start last to give that build time to fill it
    early = [suite for suite in suites if suite not in COVERAGE_SUITES]
    late = [suite for suite in suites if suite in COVERAGE_SUITES]
    baseline_failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        def start(batch):
            build_jobs = max(1, args.jobs // max(1, len(batch)))
            return {pool.submit(run, f"base_{suite}", suite, suites[suite], None, args.python, build_jobs): suite
                    for suite in batch}

        pending = start(early or late)
        waiting = late if early else []
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = pending.pop(future)
                outcome, elapsed = future.result()
                if isinstance(item, str):
                    verdict = "passed" if outcome == SURVIVED else outcome
                    print(f"base\t{item}\t{verdict}\t{elapsed:.0f} s", flush=True)
                    if outcome != SURVIVED:
                        baseline_failed.append(item)
                    else:
                        for row in rows:
                            if row["suite"] == item:
                                tests = [row["test"]] if row["test"] else []
                                pending[pool.submit(run, row["id"], item, tests, row, args.python, 1)] = row
                    if waiting and not any(isinstance(other, str) for other in pending.values()):
                        pending.update(start(waiting))
                        waiting = []
                else:
                    outcomes[item["id"]] = outcome
                    print(f"{item['id']}\t{item['file']}:{item['line']}\t{item['suite']}\t{outcome}\t"
                          f"{elapsed:.0f} s", flush=True)

    for suite in baseline_failed:
        for row in rows:
            if row["suite"] == suite:
                outcomes[row["id"]] = "not run, the unchanged RTL fails"

    # a row that cannot be applied or built fails even when waived
    survivors = [name for name, outcome in outcomes.items()
                 if outcome != KILLED and (outcome != SURVIVED or
                                           (name not in waived and name not in equivalent and name not in unresolved))]
    for name in sorted(set(outcomes) & set(equivalent)):
        print(f"{name}\tproved equivalent: {equivalent[name]}")
    for name in sorted(set(outcomes) & set(waived)):
        print(f"{name}\twaived: {waived[name]}")
    still_open = sorted(name for name in set(outcomes) & set(unresolved) if outcomes[name] == SURVIVED)
    for name in still_open:
        print(f"{name}\tsurvived, known issue: {unresolved[name]}")
    for name in sorted(name for name in set(outcomes) & set(unresolved) if outcomes[name] == KILLED):
        print(f"{name}\tnow killed, take it off dv/mutants/open.tsv")
    for name in sorted(survivors):
        print(f"{name}\tFAILED\t{outcomes[name]}")
    resolved = len(outcomes) - len(survivors) - len(still_open)
    print(f"{resolved} of {len(outcomes)} killed, proved equivalent or waived, {len(still_open)} survived as known issues")
    return 1 if survivors or baseline_failed else 0


if __name__ == "__main__":
    sys.exit(main())
