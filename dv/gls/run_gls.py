#!/usr/bin/env python3
import argparse
import os
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv")]

from run import SEED, load_config, read_results  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--cells", type=Path, required=True, help="directory of the standard-cell models")
    args = parser.parse_args()

    config = load_config("gls", Path(__file__).resolve().parent / "config.py")
    build_dir = ROOT / "build" / "gls" / "sim"
    build_dir.mkdir(parents=True, exist_ok=True)
    models = sorted(args.cells.glob("asap7sc7p5t_*.v"))
    if not args.netlist.is_file() or not models:
        print(f"missing netlist {args.netlist} or cell models in {args.cells}")
        return 2

    sim = cocotb_runner.get_runner("icarus")
    try:
        sim.build(
            sources=models + [args.netlist],
            hdl_toplevel=config.TOPLEVEL,
            timescale=("1ns", "1ps"),
            build_dir=build_dir,
            always=True,
            log_file=build_dir / "build.log",
        )
    except (RuntimeError, SystemExit, ValueError) as error:
        print(f"netlist build failed ({error}), see {build_dir / 'build.log'}")
        return 2

    os.environ["SIM_CMD_PREFIX"] = f"timeout {config.TIMEOUT_S}"
    sys.path[:0] = [str(ROOT / "dv" / "gls"), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tests")]
    lines = []
    failed = 0
    for module, testcases in config.TESTS.items():
        results = build_dir / f"{module}.xml"
        results.unlink(missing_ok=True)
        try:
            sim.test(
                test_module=module,
                hdl_toplevel=config.TOPLEVEL,
                hdl_toplevel_lang="verilog",
                testcase=testcases,
                seed=SEED,
                build_dir=build_dir,
                results_xml=str(results),
            )
        except (RuntimeError, SystemExit) as error:
            print(f"{module}: simulation ended abnormally ({error})")
        outcomes = read_results(results) if results.is_file() else {}
        for test in testcases:
            status = outcomes.get(test, "ERROR")
            failed += status != "PASS"
            lines.append(f"{status:<6} gls.{test}")

    print("\n".join(lines))
    print(f"{len(lines) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
