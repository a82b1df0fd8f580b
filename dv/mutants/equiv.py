#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

from run import ROOT, TABLE, apply, load_rows

WORK = ROOT / "build/mutants/equiv"


def units(skip):
    files = []
    for name in ("rtl/cln_common.f", "rtl/cln_units.f"):
        for token in (ROOT / name).read_text().split():
            if token.startswith("+incdir+"):
                files.append("+incdir+" + str(ROOT / token[len("+incdir+"):]))
            elif token != skip:
                files.append(str(ROOT / token))
    return " ".join(files)


def netlist(module, source, name, others, folder):
    # the RAM wrappers stay black boxes, so both sides share them and their contents are not modelled
    script = (f"read_slang --keep-hierarchy --top {module} {others} {source}; hierarchy -top {module}; "
              f"blackbox cln_ram*; proc; flatten; memory; opt_clean; rename {module} {name}; "
              f"write_rtlil {folder / name}.il")
    subprocess.run(["yosys", "-q", "-l", str(folder / f"{name}.log"), "-p", script], check=True,
                   capture_output=True)


def prove(row):
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    (folder / Path(row["file"]).parent).mkdir(parents=True)
    shutil.copy2(ROOT / row["file"], folder / row["file"])
    problem = apply(row, folder)
    if problem:
        return problem
    module = Path(row["file"]).stem
    others = units(row["file"])
    netlist(module, ROOT / row["file"], "gold", others, folder)
    netlist(module, folder / row["file"], "gate", others, folder)
    script = (f"read_rtlil {folder / 'gold.il'}; read_rtlil {folder / 'gate.il'}; equiv_make gold gate equiv; "
              "hierarchy -top equiv; async2sync; equiv_simple -seq 4; equiv_induct -seq 4; equiv_status -assert")
    result = subprocess.run(["yosys", "-q", "-l", str(folder / "equiv.log"), "-p", script],
                            capture_output=True, text=True)
    return "equivalent" if result.returncode == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser(description="prove a mutant row equivalent to its module with yosys")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    rows = {row["id"]: row for row in load_rows(TABLE)}
    unknown = [name for name in args.ids if name not in rows]
    if unknown:
        print(f"unknown rows: {' '.join(unknown)}")
        return 1
    outcomes = {name: prove(rows[name]) for name in args.ids}
    for name, outcome in outcomes.items():
        print(f"{name}\t{rows[name]['file']}\t{outcome}")
    return 0 if all(outcome == "equivalent" for outcome in outcomes.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
