#!/usr/bin/env python3
import argparse
import ast
import importlib.util
import multiprocessing
import os
import shutil
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

ROOT = Path(__file__).resolve().parent.parent
SEED = 1
DEFAULT_TIMEOUT_S = 1800
BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O3",
    # one shared copy of each module keeps the four-engine top compiling in minutes
    "-fno-inline",
    "-CFLAGS", "-O1",
]
PLUSARGS = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
# line coverage counts every branch arm as its own point, toggle coverage is left out to keep the top small
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
TESTCASES = []
OPTIONS = {"coverage": False, "jobs": 1, "build": True, "test": True}


def discover():
    suites = {path.parent.name: path for path in sorted(ROOT.glob("dv/units/*/config.py"))}
    if (ROOT / "dv/tests/config.py").is_file():
        suites["tests"] = ROOT / "dv/tests/config.py"
    for path in sorted(ROOT.glob("dv/tests/builds/*/config.py")):
        suites[f"tests_{path.parent.name}"] = path
    return suites


def load_config(name, path):
    spec = importlib.util.spec_from_file_location(f"config_{name}", path)
    config = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(config)
    return config


def read_results(path):
    outcomes = {}
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        if case.find("skipped") is not None:
            outcomes[case.get("name")] = "SKIP"
        elif case.find("failure") is not None or case.find("error") is not None:
            outcomes[case.get("name")] = "FAIL"
        else:
            outcomes[case.get("name")] = "PASS"
    return outcomes


def listed_tests(config, path):
    # a test's watchdog budget stands in for its run time when the tests are dealt to shards
    tests = []
    for module in config.TEST_MODULE.split(","):
        source = path.parent / f"{module.strip()}.py"
        if not source.is_file():
            source = ROOT / "dv" / "tests" / f"{module.strip()}.py"
        for node in ast.parse(source.read_text()).body:
            if not isinstance(node, ast.AsyncFunctionDef):
                continue
            for decorator in node.decorator_list:
                call = decorator if isinstance(decorator, ast.Call) else None
                target = call.func if call else decorator
                label = target.attr if isinstance(target, ast.Attribute) else getattr(target, "id", "")
                if label not in ("testcase", "test"):
                    continue
                cycles = 200_000
                for keyword in call.keywords if call else []:
                    if keyword.arg == "cycles" and isinstance(keyword.value, ast.Constant):
                        cycles = keyword.value.value
                tests.append((node.name, cycles))
    return tests


def deal(tests, count):
    shards = [[] for _ in range(count)]
    loads = [0] * count
    for test, cycles in sorted(tests, key=lambda item: -item[1]):
        index = loads.index(min(loads))
        shards[index].append(test)
        loads[index] += cycles
    return [shard for shard in shards if shard]


def run_shard(sim, config, build_dir, shard, index, plusargs):
    results = build_dir / f"results_{index}.xml"
    results.unlink(missing_ok=True)
    log = build_dir / f"shard_{index}.log"
    if OPTIONS["coverage"]:
        plusargs = plusargs + [f"+verilator+coverage+file+{build_dir / f'coverage_{index}.dat'}"]
    try:
        sim.test(
            test_module=config.TEST_MODULE,
            hdl_toplevel=config.TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase=shard,
            seed=SEED,
            plusargs=plusargs,
            build_dir=build_dir,
            test_dir=build_dir / f"shard_{index}",
            results_xml=str(results),
            log_file=log,
        )
    except (RuntimeError, SystemExit):
        pass
    return 0


def run_shards(name, sim, config, build_dir, shards, plusargs):
    context = multiprocessing.get_context("fork")
    workers = [context.Process(target=run_shard, args=(sim, config, build_dir, shard, index, plusargs))
               for index, shard in enumerate(shards)]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()

    outcomes = {}
    for index, shard in enumerate(shards):
        log = build_dir / f"shard_{index}.log"
        if log.is_file():
            print(log.read_text(errors="replace"), end="")
        results = build_dir / f"results_{index}.xml"
        if not results.is_file():
            print(f"{name}: shard {index} wrote no results file")
            return None
        found = read_results(results)
        # a test that a crashed simulator never reported is a failure
        for test in shard:
            outcomes[test] = found.get(test, "FAIL")
            if test not in found:
                print(f"{name}: {test} has no result")
    return outcomes


def run_suite(name, path):
    config = load_config(name, path)
    coverage = OPTIONS["coverage"]
    build_dir = ROOT / "build" / ("cov" if coverage else "sim") / name
    build_dir.mkdir(parents=True, exist_ok=True)
    filelist_args = []
    for filelist in config.FILELISTS:
        filelist_args += ["-f", str(ROOT / filelist)]

    sim = cocotb_runner.get_runner("verilator")
    if OPTIONS["build"]:
        try:
            sim.build(
                sources=[ROOT / source for source in config.SOURCES],
                hdl_toplevel=config.TOPLEVEL,
                parameters=config.PARAMETERS,
                defines=config.DEFINES,
                build_args=BUILD_ARGS + (COVERAGE_ARGS if coverage else []) + filelist_args +
                list(getattr(config, "BUILD_ARGS", [])),
                build_dir=build_dir,
                cwd=ROOT,
                log_file=build_dir / "build.log",
            )
        except (RuntimeError, SystemExit, ValueError) as error:
            print(f"{name}: build failed ({error}), see {build_dir / 'build.log'}")
            return "build"
    elif not (build_dir / config.TOPLEVEL).is_file():
        print(f"{name}: no simulator in {build_dir}, run the build first")
        return "build"
    if not OPTIONS["test"]:
        return "built"

    # cocotb reads the simulator prefix from the environment
    os.environ["SIM_CMD_PREFIX"] = f"timeout {getattr(config, 'TIMEOUT_S', DEFAULT_TIMEOUT_S)}"
    sys.path[:0] = [str(path.parent), str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tests")]
    results = build_dir / "results.xml"
    plusargs = list(PLUSARGS)
    shard_count = min(getattr(config, "SHARDS", 1), OPTIONS["jobs"])
    # tests named on the command line, or else the tests a reduced top lists
    selected = TESTCASES or getattr(config, "TESTCASES", None)
    if coverage:
        for data in build_dir.glob("coverage*.dat"):
            data.unlink()
    if shard_count > 1:
        tests = listed_tests(config, path)
        if selected:
            tests = [item for item in tests if item[0] in selected]
        shards = deal(tests, shard_count)
        if len(shards) > 1:
            try:
                outcomes = run_shards(name, sim, config, build_dir, shards, plusargs)
            finally:
                del sys.path[:4]
            if outcomes is None:
                return None
            for test in selected or []:
                if test not in outcomes:
                    print(f"{name}: {test} is not a test of {config.TEST_MODULE}")
                    outcomes[test] = "FAIL"
            return outcomes, set(getattr(config, "KNOWN_FAIL", []))
    if coverage:
        plusargs.append(f"+verilator+coverage+file+{build_dir / 'coverage.dat'}")
    try:
        sim.test(
            test_module=config.TEST_MODULE,
            hdl_toplevel=config.TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase=selected,
            seed=SEED,
            plusargs=plusargs,
            build_dir=build_dir,
            results_xml=str(results),
        )
    except (RuntimeError, SystemExit) as error:
        print(f"{name}: simulation ended abnormally ({error})")
    finally:
        del sys.path[:4]

    if not results.is_file():
        print(f"{name}: no results file {results}")
        return None
    return read_results(results), set(getattr(config, "KNOWN_FAIL", []))


def use_compiler_cache():
    # mutant copies differ in one module, so most objects of a rebuild come from the cache
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="*")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--testcase", action="append", default=[])
    parser.add_argument("--coverage", action="store_true",
                        help="build in build/cov with coverage and write build/cov/<suite>/coverage*.dat")
    stages = parser.add_mutually_exclusive_group()
    stages.add_argument("--build-only", action="store_true", help="build the selected suites and run no test")
    stages.add_argument("--no-build", action="store_true", help="run the tests on the simulator built before")
    args = parser.parse_args()
    TESTCASES[:] = args.testcase
    use_compiler_cache()
    OPTIONS["coverage"] = args.coverage
    OPTIONS["jobs"] = args.jobs
    OPTIONS["build"] = not args.no_build
    OPTIONS["test"] = not args.build_only

    suites = discover()
    if args.list:
        print("\n".join(suites))
        return 0
    unknown = [name for name in args.suites if name not in suites]
    if unknown:
        print(f"unknown suites: {' '.join(unknown)}")
        return 1
    selected = args.suites or [name for name, path in suites.items()
                               if not getattr(load_config(name, path), "MANUAL", False)]
    if not selected:
        print("no test suites found")
        return 1
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = args.jobs

    counts = {"PASS": 0, "FAIL": 0, "SKIP": 0, "XFAIL": 0, "XPASS": 0}
    lines = []
    build_failed = False
    no_results = False
    for name in selected:
        outcome = run_suite(name, suites[name])
        if outcome == "built":
            lines.append(f"BUILT  {name}")
            continue
        if outcome == "build":
            build_failed = True
            counts["FAIL"] += 1
            lines.append(f"ERROR  {name} did not build")
            continue
        if outcome is None:
            no_results = True
            counts["FAIL"] += 1
            lines.append(f"ERROR  {name}")
            continue
        outcomes, known_fail = outcome
        if not outcomes:
            counts["FAIL"] += 1
            lines.append(f"ERROR  {name} ran no test")
        for test, status in outcomes.items():
            if test in known_fail and status != "SKIP":
                status = "XFAIL" if status == "FAIL" else "XPASS"
            counts[status] += 1
            lines.append(f"{status:<6} {name}.{test}")

    print("\n".join(lines))
    if not OPTIONS["test"]:
        print(f"{len(selected) - counts['FAIL']} of {len(selected)} suites built")
        return 2 if build_failed else 0
    if counts["XFAIL"] or counts["XPASS"]:
        print(f"known issues: {counts['XFAIL']} still failing, {counts['XPASS']} now passing")
    passed = counts["PASS"] + counts["XPASS"]
    print(f"{passed} passed, {counts['FAIL']} failed, {counts['SKIP']} skipped")
    if build_failed:
        return 2
    if no_results:
        return 3
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
