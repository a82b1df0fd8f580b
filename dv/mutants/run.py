#!/usr/bin/env python3
import argparse
import concurrent.futures
import heapq
import importlib.util
import itertools
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"
OPEN = ROOT / "dv/mutants/open.tsv"
PROVER = ROOT / "dv/mutants/equiv.py"
WORK = ROOT / "build/mutants"
WAIVER_LIMIT = 2
PROOF_TIMEOUT_S = 1800
COPIED = ["rtl", "dv", "Makefile"]
MOVE_LIMIT = 20
KILLED = "killed"
PROVED = "proved"
SURVIVED = "survived"
NOT_BUILT = "does not build"
NOT_ELABORATED = "does not elaborate"

# exit codes of dv/run.py
TEST_FAILED = 1
BUILD_FAILED = 2
NO_RESULTS = 3


def load_module(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# the unit testbenches are built with coverage so that their objects come from the cache of make coverage;
# the top-level suites are built without it, because their rows run long and such a build simulates the
# default top about 1.6 times as fast
COVERAGE_BUILDS = {suite for suite in load_module("coverage_run", ROOT / "dv/coverage/run.py").SUITES
                   if not suite.startswith("tests")}
RUNNER = load_module("dv_run", ROOT / "dv/run.py")


def load_rows(path):
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def suite_path(suite):
    if suite == "tests":
        return ROOT / "dv/tests/config.py"
    if suite.startswith("tests_"):
        return ROOT / "dv/tests/builds" / suite[len("tests_"):] / "config.py"
    return ROOT / "dv/units" / suite / "config.py"


def suite_config(suite):
    path = suite_path(suite)
    return load_module(f"config_{suite}", path) if path.is_file() else None


def watchdog_budgets(suite, config):
    # the top-level tests carry a cycle watchdog, which orders the runs, the longest first; a unit testbench
    # has none and its runs go last
    if not suite.startswith("tests"):
        return {}
    return dict(RUNNER.listed_tests(config, suite_path(suite)))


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


def changed_line(original, copy):
    pairs = itertools.zip_longest(original.read_text().splitlines(), copy.read_text().splitlines())
    return next((number for number, (old, new) in enumerate(pairs, 1) if old != new), None)


def build_errors(row, copy, suite):
    # a build that Verilator stops only at the changed line reports that error, any other stays a build error
    log = copy / "build" / ("cov" if suite in COVERAGE_BUILDS else "sim") / suite / "build.log"
    if not log.is_file():
        return "build error"
    location = f"{row['file']}:{changed_line(ROOT / row['file'], copy / row['file'])}:"
    # the source lines that Verilator quotes start with a line number and a bar
    errors = [line for line in log.read_text().splitlines()
              if "error" in line.lower() and not re.match(r"\s*\d*\s*\|", line)]
    found = [line.split(location, 1)[1] for line in errors if location in line and line.startswith("%Error: ")]
    others = [line for line in errors if location not in line and not line.startswith("%Error: Exiting due to")]
    if not found or others:
        return "build error"
    return f"{NOT_BUILT}, {found[0].split(': ', 1)[-1]}"


def run(name, suite, tests, row, python, build_jobs, stage=None):
    copy = WORK / name
    if stage != "--no-build":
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
    if suite in COVERAGE_BUILDS:
        command.append("--coverage")
    if stage:
        command.append(stage)
    for test in tests:
        command += ["--testcase", test]

    # every copy compiles through one cache, and paths below the copy are hashed as relative paths
    environment = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build/ccache")),
                       CCACHE_BASEDIR=str(copy))
    started = time.monotonic()
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True, env=environment)
    elapsed = time.monotonic() - started
    log = "build.log" if stage == "--build-only" else "mutant.log"
    (copy / log).write_text(result.stdout + result.stderr)
    if result.returncode == TEST_FAILED:
        return KILLED, elapsed
    if result.returncode == 0:
        return SURVIVED, elapsed
    if result.returncode == BUILD_FAILED:
        return build_errors(row, copy, suite) if row else "build error", elapsed
    if result.returncode == NO_RESULTS:
        return "no result, time-out or crash", elapsed
    return f"run error {result.returncode}", elapsed


def proof_options(arguments):
    # the options of equiv.py, read again here to know the outcome its proof prints
    parser = argparse.ArgumentParser(prog="equiv.py", add_help=False, exit_on_error=False)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--after-reset", type=int)
    parser.add_argument("--parameter", action="append", default=[])
    parser.add_argument("--induction", type=int)
    parser.add_argument("--unread", nargs=2, default=(None, "="))
    parser.add_argument("--ram-ports", action="store_true")
    parser.add_argument("--assume")
    parser.add_argument("--invariant")
    parser.add_argument("--step", action="store_true")
    parser.add_argument("--top")
    parser.add_argument("--elaborate")
    parser.add_argument("--cut", action="append", default=[])
    parser.add_argument("--solver", choices=("yices", "bitwuzla", "boolector", "z3"))
    try:
        options, unknown = parser.parse_known_args(shlex.split(arguments))
    except (argparse.ArgumentError, ValueError, SystemExit):
        return None
    return None if unknown else options


def proved_outcome(options):
    # equiv.py picks its mode in this order
    register, guard = options.unread
    depth = options.induction
    if options.elaborate is not None:
        return f"{NOT_ELABORATED}, {options.elaborate}"
    if options.after_reset is not None:
        return f"state equal from cycle {options.after_reset} after reset"
    if depth is not None and options.assume is not None:
        return f"equal while {options.assume}, by {depth}-induction"
    if depth is not None and options.ram_ports:
        if register is None:
            return f"equal with RAM ports compared, by {depth}-induction"
        return f"equal with RAM ports compared, except {register} while {guard}, by {depth}-induction"
    step = "next state and outputs equal" + (f" with {' '.join(options.cut)} cut out" if options.cut else "")
    if options.step and register:
        return (f"{step}, except {register} while {guard}" +
                (f", keeping {options.invariant}" if options.invariant is not None else "") +
                (f", assuming {options.assume}" if options.assume is not None else ""))
    if options.step:
        return step
    if depth is not None:
        return f"equal by {depth}-induction" if register is None else \
            f"equal except {register} while {guard}, by {depth}-induction"
    return "equivalent"


def prove(name, arguments, python):
    options = proof_options(arguments)
    if options is None or options.ids != [name]:
        return f"unparsed proof arguments, expected options of equiv.py and the row {name} alone", 0.0
    expected = proved_outcome(options)

    # equiv.py runs yosys and the solvers as children, so a time-out ends its whole process group
    started = time.monotonic()
    process = subprocess.Popen([python, str(PROVER), *shlex.split(arguments)], cwd=PROVER.parent,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=PROOF_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return f"proof error, no outcome within {PROOF_TIMEOUT_S} s", time.monotonic() - started
    elapsed = time.monotonic() - started
    (WORK / "equiv").mkdir(parents=True, exist_ok=True)
    (WORK / "equiv" / f"{name}.log").write_text(output)

    lines = [line.split("\t", 2) for line in output.splitlines() if line.startswith(name + "\t")]
    if process.returncode not in (0, 1) or len(lines) != 1 or len(lines[0]) != 3:
        return f"proof error, exit code {process.returncode}, see build/mutants/equiv/{name}.log", elapsed
    outcome = lines[0][2]
    if outcome == expected and process.returncode == 0:
        return f"{PROVED}, {outcome}", elapsed
    if outcome == "not proved" or outcome.startswith("not proved, ") or outcome == "line gone":
        return outcome, elapsed
    return f"proof error, unparsed outcome: {outcome}", elapsed


def check_lists(rows, waivers, equivalent, open_rows):
    problems = []
    if len(waivers) > WAIVER_LIMIT:
        problems.append(f"dv/mutants/waivers.tsv holds {len(waivers)} rows, at most {WAIVER_LIMIT} are allowed")
    names = {row["id"] for row in rows}
    for path, listed in ((WAIVERS, waivers), (EQUIVALENT, equivalent)):
        for row in listed:
            if row["id"] not in names:
                problems.append(f"{row['id']} of {path.name} is no row of {TABLE.name}")
            if not row.get("reason"):
                problems.append(f"{row['id']} of {path.name} gives no reason")
    for row in equivalent:
        if not row.get("proof"):
            problems.append(f"{row['id']} of {EQUIVALENT.name} lists no proof")
    for row in waivers + equivalent:
        options = proof_options(row["proof"]) if row.get("proof") else None
        if row.get("proof") and (options is None or options.ids != [row["id"]]):
            problems.append(f"the proof of {row['id']} is not a call of equiv.py on that row alone")
    for row in equivalent:
        options = proof_options(row["proof"]) if row.get("proof") else None
        if options is not None and options.elaborate is not None:
            problems.append(f"{row['id']} of {EQUIVALENT.name} names a check that proves no equivalence")
    for name in sorted({row["id"] for row in waivers} & {row["id"] for row in equivalent}):
        problems.append(f"{name} is both waived and proved equivalent")
    for row in open_rows:
        if row["id"] not in names:
            problems.append(f"{row['id']} of {OPEN.name} is no row of {TABLE.name}")
        if not row.get("reason"):
            problems.append(f"{row['id']} of {OPEN.name} gives no reason")
    settled = {row["id"] for row in waivers + equivalent}
    for name in sorted({row["id"] for row in open_rows} & settled):
        problems.append(f"{name} is open and also waived or proved equivalent")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--suites", default="", help="comma-separated suites whose rows run")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="simulator builds and runs side by side")
    args = parser.parse_args()

    rows = load_rows(TABLE)
    waiver_rows = load_rows(WAIVERS)
    equivalent_rows = load_rows(EQUIVALENT)
    open_rows = load_rows(OPEN)
    problems = check_lists(rows, waiver_rows, equivalent_rows, open_rows)
    for problem in problems:
        print(f"FAILED\t{problem}")
    if problems:
        return 1
    waived = {row["id"]: row["reason"] for row in waiver_rows}
    equivalent = {row["id"]: row["reason"] for row in equivalent_rows}
    open_reasons = {row["id"]: row["reason"] for row in open_rows}
    proofs = {row["id"]: row["proof"] for row in waiver_rows + equivalent_rows if row.get("proof")}
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.suites:
        rows = [row for row in rows if row["suite"] in args.suites.split(",")]
    if not rows:
        print("no mutant rows selected")
        return 1

    configs = {suite: suite_config(suite) for suite in {row["suite"] for row in rows}}
    outcomes = {}
    proved = {}
    selected_proofs = [row["id"] for row in rows if row["id"] in proofs]
    for row in rows:
        problem = check_row(row, configs)
        if problem:
            outcomes[row["id"]] = problem
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['suite']}\t{problem}", flush=True)
    rows = [row for row in rows if row["id"] not in outcomes]

    # a row that a proof settles is not simulated, because its outcome rests on the proof alone, except a
    # waiver whose check needs the mutant's build to fail
    for row in rows:
        if row["id"] in proofs and proof_options(proofs[row["id"]]).elaborate is None:
            outcomes[row["id"]] = SURVIVED
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['suite']}\tnot simulated, settled by its proof",
                  flush=True)
    rows = [row for row in rows if row["id"] not in outcomes]

    # the rows' tests also run on an unchanged copy of each suite, which shows that a failing test is down to
    # the mutant. That copy is built first to fill the compiler cache, and its tests run beside the rows,
    # whose outcomes wait for its verdict.
    suites = {}
    for row in rows:
        tests = suites.setdefault(row["suite"], [])
        if row["test"] and row["test"] not in tests:
            tests.append(row["test"])
    # a row without a test runs the whole suite, so its unchanged copy runs the whole suite too
    for row in rows:
        if not row["test"]:
            suites[row["suite"]] = []
    budgets = {suite: watchdog_budgets(suite, configs[suite]) for suite in suites}

    # the unit testbenches start after the top-level builds to give make coverage time to fill the cache
    early = [suite for suite in suites if suite not in COVERAGE_BUILDS]
    late = [suite for suite in suites if suite in COVERAGE_BUILDS]
    waiting = late if early else []
    baseline_failed = []
    verdicts = {}
    built = set()
    held = {suite: [] for suite in suites}
    ready = []
    running = {}
    order = itertools.count()

    def queue(kind, item, priority):
        heapq.heappush(ready, (priority, next(order), kind, item))

    def queue_builds(batch):
        for suite in batch:
            queue("build", suite, (0, 0))
        return max(1, args.jobs // max(1, len(batch)))

    def report(suite, line):
        if suite in baseline_failed:
            return
        if suite in verdicts:
            print(line, flush=True)
        else:
            held[suite].append(line)

    build_jobs = queue_builds(early or late)
    # a proof over a module that holds the changed one runs for minutes and starts first, the others follow
    # the first builds
    for name in selected_proofs:
        queue("proof", name, (-1, 0) if proof_options(proofs[name]).top else (0, 0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while ready or running:
            while ready and len(running) < args.jobs:
                _, _, kind, item = heapq.heappop(ready)
                if kind == "build":
                    future = pool.submit(run, f"base_{item}", item, suites[item], None, args.python, build_jobs,
                                         "--build-only")
                elif kind == "proof":
                    future = pool.submit(prove, item, proofs[item], args.python)
                elif kind == "base":
                    shards = max(1, min(len(suites[item]), args.jobs // 2))
                    future = pool.submit(run, f"base_{item}", item, suites[item], None, args.python, shards,
                                         "--no-build")
                else:
                    tests = [item["test"]] if item["test"] else []
                    future = pool.submit(run, item["id"], item["suite"], tests, item, args.python, 1)
                running[future] = (kind, item)

            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = running.pop(future)
                outcome, elapsed = future.result()
                if kind == "proof":
                    proved[item] = outcome
                    print(f"proof\t{item}\t{outcome}\t{elapsed:.1f} s", flush=True)
                elif kind == "build":
                    if outcome != SURVIVED:
                        print(f"base\t{item}\t{outcome}\t{elapsed:.0f} s", flush=True)
                        baseline_failed.append(item)
                        verdicts[item] = outcome
                        continue
                    built.add(item)
                    # the longest watchdog budget starts first
                    base_budget = max((budgets[item].get(test, 0) for test in suites[item]), default=0)
                    queue("base", item, (1, -base_budget))
                    for row in rows:
                        if row["suite"] == item:
                            queue("row", row, (1, -budgets[item].get(row["test"], 0)))
                elif kind == "base":
                    verdict = "passed" if outcome == SURVIVED else outcome
                    print(f"base\t{item}\t{verdict}\t{elapsed:.0f} s", flush=True)
                    verdicts[item] = verdict
                    if outcome != SURVIVED:
                        baseline_failed.append(item)
                    for line in held.pop(item):
                        report(item, line)
                else:
                    outcomes[item["id"]] = outcome
                    report(item["suite"], f"{item['id']}\t{item['file']}:{item['line']}\t{item['suite']}\t"
                                          f"{outcome}\t{elapsed:.0f} s")
                if waiting and all(suite in verdicts or suite in built for suite in early):
                    build_jobs = queue_builds(waiting)
                    waiting = []

    for suite in baseline_failed:
        for row in rows:
            if row["suite"] == suite:
                outcomes[row["id"]] = "not run, the unchanged RTL fails"

    # the proof of a waived row backs its reason, so it must hold as well
    unproved = sorted(name for name, outcome in proved.items() if not outcome.startswith(PROVED + ", "))

    # a row that cannot be applied or built fails even when waived, unless its waiver's check shows that the
    # mutant does not elaborate and the simulator stopped only at the changed line
    def unbuilt_waiver(name, outcome):
        return (outcome.startswith(NOT_BUILT + ", ") and name in waived and name in proved
                and name not in unproved and proof_options(proofs[name]).elaborate is not None)

    survivors = [name for name, outcome in outcomes.items()
                 if outcome != KILLED and (outcome != SURVIVED or (name not in waived and name not in equivalent))
                 and not unbuilt_waiver(name, outcome)]
    # a row listed open survives as a known issue, so it is reported but does not fail the run
    known_open = sorted(name for name in survivors if name in open_reasons and outcomes[name] == SURVIVED)
    survivors = [name for name in survivors if name not in known_open]
    failed = set(survivors) | (set(unproved) & set(outcomes))
    killed = [name for name, outcome in outcomes.items() if outcome == KILLED and name not in failed]
    listed_equivalent = sorted(set(outcomes) & set(equivalent) - failed - set(killed))
    listed_waived = sorted(set(outcomes) & set(waived) - failed - set(killed))
    for name in listed_equivalent:
        print(f"{name}\tproved equivalent: {equivalent[name]}")
    for name in listed_waived:
        print(f"{name}\twaived: {waived[name]}")
    for name in known_open:
        print(f"{name}\topen, known issue: {open_reasons[name]}")
    for name in sorted(survivors):
        print(f"{name}\tFAILED\t{outcomes[name]}")
    for name in unproved:
        print(f"{name}\tFAILED\tproof {proofs[name]}: {proved[name]}")
    print(f"{len(outcomes)} rows: {len(killed)} killed, {len(listed_equivalent)} proved equivalent, "
          f"{len(listed_waived)} waived, {len(known_open)} open, {len(failed)} failed; "
          f"{len(proved) - len(unproved)} of {len(proved)} proofs proved")
    return 1 if survivors or baseline_failed or unproved else 0


if __name__ == "__main__":
    sys.exit(main())
