#!/usr/bin/env python3
import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNIT_DIRS = ["rtl/host", "rtl/prof", "rtl/engine", "rtl/map"]
COLUMNS = ["id", "file", "line", "kind", "old", "new", "suite", "test"]

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"(?<!\+)\+(?![+:])", "-"),
    (r"(?<![-<])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|valid|ready|state|busy|count|ptr|head|tail|credit|pin|tag|enable"
                     r"|stall|last|done|req|grant|full|empty|park|move|step")
SKIP = re.compile(r"^\s*(//|`|input|output|inout|wire|reg|localparam|parameter|module|endmodule|end\b|begin\b"
                  r"|\.|\)|\(|assert|cover|generate|endgenerate|genvar|integer|function|endfunction)")


# reset polarity and loop bounds give build errors or trivial faults
NO_FAULT = re.compile(r"if \(!?rst_n\)|\bfor \(")


def sources(files):
    if files:
        return sorted(ROOT / name for name in files)
    return [path for unit_dir in UNIT_DIRS for path in sorted((ROOT / unit_dir).glob("*.v"))]


def git(*arguments):
    return subprocess.run(["git", *arguments], cwd=ROOT, capture_output=True, text=True, check=True).stdout


def changed_lines(revision):
    # the diff runs against the working tree, so its new line numbers are the ones drawn
    lines = set()
    path = None
    diff = git("diff", "-U0", "--no-color", "--no-ext-diff", "--no-prefix", revision, "--", "rtl/")
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = None if text == "+++ /dev/null" else text[4:]
        elif text.startswith("@@ ") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            start, count = int(match[1]), int(match[2] or 1)
            lines.update((path, number) for number in range(start, start + count))
    return lines


def blamed_lines(paths, commits):
    lines = set()
    for path in paths:
        for text in git("blame", "--porcelain", "--", path).splitlines():
            match = re.match(r"([0-9a-f]{40}) \d+ (\d+)", text)
            if match and match[1] in commits:
                lines.add((path, int(match[2])))
    return lines


def candidates(files=None, lines=None):
    rows = []
    for path in sources(files):
        name = str(path.relative_to(ROOT))
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if lines is not None and (name, number) not in lines:
                continue
            if SKIP.match(text) or NO_FAULT.search(text) or not text.strip():
                continue
            mutation = mutate(text)
            if mutation is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            rows.append((name, number, kind, text, mutation))
    return rows


def mutate(text):
    code = text.split("//")[0]
    if "<=" in code:
        target, _, expression = code.partition("<=")
        prefix = target + "<="
    elif re.search(r"\bassign\b", code) or "=" in code:
        target, _, expression = code.partition("=")
        prefix = target + "="
    else:
        prefix, expression = "", code
    for pattern, replacement in OPERATORS:
        changed, count = re.subn(pattern, replacement, expression, count=1)
        if count:
            return (prefix + changed + text[len(code):]).rstrip()
    return None


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True, check=True).stdout
    source_file = ROOT / "build" / "mutant_seed.bin"
    source_file.parent.mkdir(exist_ok=True)
    source_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def suite_for(path):
    if "cln_map_seed" in path or "cln_map_lookup" in path:
        return "map_seed", ""
    if "cln_map_sort" in path:
        return "map_sort", ""
    if "cln_map_chain" in path:
        return "map_chain", ""
    if "cln_map_pick" in path:
        return "map_pick", ""
    if "rtl/map/" in path:
        return "map", ""
    if "cln_rdma" in path:
        return "rdma", ""
    if "cln_pe" in path or "cln_array" in path:
        return "array", ""
    if "cln_regs" in path:
        return "tests", "test_registers"
    if "cln_prof" in path:
        return "tests", "test_profile_commit_errors"
    return "tests", "test_random_global"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="coastline")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw from these RTL files instead of every file of the unit folders")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines that the working tree adds or changes against this revision")
    parser.add_argument("--except", dest="excepted", nargs="+", default=[], metavar="COMMIT",
                        help="with --since, leave out lines that git blame gives to these commits")
    args = parser.parse_args()
    if args.excepted and not args.since:
        parser.error("--except needs --since")

    lines = None
    if args.since:
        lines = changed_lines(args.since)
        commits = {git("rev-parse", "--verify", f"{commit}^{{commit}}").strip() for commit in args.excepted}
        if commits:
            lines -= blamed_lines(sorted({path for path, _ in lines}), commits)

    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    taken = {(row[1], row[2]) for row in existing}
    pool = [row for row in candidates(args.files, lines) if (row[0], str(row[1])) not in taken]
    keys = {f"{row[0]}:{row[1]}": row for row in pool}
    half = args.count // 2
    drawn = []
    for kind, count in (("control", half), ("data", args.count - half)):
        lines = [key for key, row in keys.items() if row[2] == kind]
        drawn += [keys[key] for key in shuf(lines, count, f"{args.seed}-{kind}")]

    rows = existing[:]
    # numbers continue after the highest row
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    for path, number, kind, old, new in drawn:
        suite, test = suite_for(path)
        rows.append([f"m{next_id:02d}", path, str(number), kind, old.strip(), new.strip(), suite, test])
        next_id += 1
    TABLE.write_text("\t".join(COLUMNS) + "\n" + "".join("\t".join(row) + "\n" for row in rows))
    print(f"{len(drawn)} rows added, {len(rows)} in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
