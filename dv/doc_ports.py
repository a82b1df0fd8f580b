#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# widths are evaluated for the default top
TOP_VALUES = {"NUM_CELLS": 64, "NUM_ENGINES": 4, "NUM_CLIENTS": 6}

# slice letters of the tables between units, as in ``rdma_req_addr[64c +: 64]``
INSTANCE_COUNT = {"n": "NUM_ENGINES", "c": "NUM_CLIENTS", "q": "CLN_NUM_QUEUES", "s": "CLN_NUM_SLOTS"}

PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:wire|reg|logic)?\s*(?:signed\s*)?"
                     r"(\[[^\]]*\])?\s*(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*(//.*)?$")
PARAM_RE = re.compile(r"parameter\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^,\n]+)")
TOKEN_RE = re.compile(r"``([^`]+)``")
DIRECTIONS = {"input": "in", "output": "out", "inout": "inout"}


def evaluate(expr, values):
    expr = expr.strip()
    expr = re.sub(r"\d+'[hH]([0-9a-fA-F_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)), expr)
    expr = re.sub(r"\d+'[dD]([0-9_]+)", lambda m: str(int(m.group(1).replace("_", ""))), expr)
    expr = re.sub(r"\d+'[bB]([01_]+)", lambda m: str(int(m.group(1).replace("_", ""), 2)), expr)
    expr = expr.replace("$clog2", "clog2")

    def name(match):
        word = match.group(0)
        if word == "clog2":
            return word
        if word not in values:
            raise ValueError(word)
        return str(values[word])

    expr = re.sub(r"[A-Za-z_]\w*", name, expr).replace("/", "//")
    try:
        return int(eval(expr, {"clog2": lambda value: max(0, (value - 1).bit_length())}))
    except Exception as error:
        raise ValueError(expr) from error


def defines():
    # the later definition of a build option is the one of the default build
    values = {}
    text = (ROOT / "rtl/include/cln_defs.vh").read_text()
    for name, expr in re.findall(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", text):
        try:
            values[name] = evaluate(expr, values)
        except ValueError:
            pass
    values.update(TOP_VALUES)
    return values


def parse_rtl():
    modules = {}
    for path in sorted((ROOT / "rtl").rglob("*.v")) + sorted((ROOT / "rtl").rglob("*.sv")):
        lines = path.read_text().splitlines()
        index = 0
        while index < len(lines):
            match = re.match(r"^\s*module\s+(\w+)", lines[index])
            if not match:
                index += 1
                continue
            params, ports = {}, []
            while index < len(lines) and not re.match(r"^\s*\);", lines[index]):
                for param, expr in PARAM_RE.findall(lines[index]):
                    params[param] = expr.strip()
                port = PORT_RE.match(lines[index])
                if port:
                    ports.append((port.group(3), DIRECTIONS[port.group(1)], port.group(2)))
                index += 1
            modules[match.group(1)] = {"path": path.relative_to(ROOT), "params": params, "ports": ports}
    return modules


def module_values(module, consts):
    values = dict(consts)
    for param, expr in module["params"].items():
        if param in TOP_VALUES:
            continue
        try:
            values[param] = evaluate(expr, values)
        except ValueError:
            pass
    return values


def range_bits(text, values):
    msb, lsb = text.strip("[]").split(":")
    return evaluate(msb, values) - evaluate(lsb, values) + 1


def parse_tables(path):
    lines = path.read_text().splitlines()
    tables = []
    section = ""
    index = 0
    while index < len(lines):
        line = lines[index]
        if index + 1 < len(lines) and line.strip() and re.match(r"^[-~^=]{3,}$", lines[index + 1]):
            section = line.strip()
        match = re.match(r"^\.\. list-table::\s*(.*)$", line)
        if not match:
            index += 1
            continue
        caption = match.group(1).strip()
        start = index + 1
        index += 1
        rows = []
        while index < len(lines) and (lines[index].startswith("   ") or not lines[index].strip()):
            text = lines[index]
            if text.startswith("   * - "):
                rows.append([[text[7:]], index + 1])
            elif text.startswith("     - ") and rows:
                rows[-1][0].append(text[7:])
            elif text.startswith("       ") and rows:
                rows[-1][0][-1] += " " + text.strip()
            index += 1
        if rows and [cell.strip() for cell in rows[0][0]][:2] == ["signal", "dir"]:
            tables.append({"caption": caption, "section": section, "line": start, "rows": rows[1:]})
    return tables


def parse_signals(cell):
    # entries are ``name[width]``, ``prefix_*``, ``a`` to ``b`` and ``prefix_*`` except ``name``
    cell = cell.strip()
    each = re.search(r"\(each (\[[^\]]+\])\)\s*$", cell)
    if each:
        cell = cell[:each.start()].strip()
    signals = []
    for part in re.split(r",\s*", cell):
        part = part.strip()
        if not part:
            continue
        names = TOKEN_RE.findall(part)
        rest = TOKEN_RE.sub("", part).strip()
        if not names or len(names) > 2 or (len(names) == 1 and rest) or (len(names) == 2 and
                                                                         rest not in ("to", "except")):
            raise ValueError(part)
        match = re.match(r"^(\w[\w*]*)(\[.*\])?$", names[0])
        if not match:
            raise ValueError(names[0])
        signals.append({"name": match.group(1), "width": match.group(2) or (each.group(1) if each else None),
                        "to": names[1] if rest == "to" else None,
                        "except": names[1] if rest == "except" else None})
    return signals


def expand(signal, ports):
    names = [port[0] for port in ports]
    if signal["to"]:
        end = re.match(r"^(\w+)", signal["to"]).group(1)
        if signal["name"] not in names or end not in names:
            return []
        return names[names.index(signal["name"]):names.index(end) + 1]
    if "*" in signal["name"]:
        return [name for name in names if fnmatch.fnmatchcase(name, signal["name"]) and name != signal["except"]]
    return [signal["name"]] if signal["name"] in names else []


def width_problem(module, port, width, consts):
    inner = width.strip("[]").replace(" ", "")
    if port[2] is not None and re.sub(r"\s+", "", port[2].strip("[]")) == inner:
        return None
    values = module_values(module, consts)
    try:
        rtl_bits = range_bits(port[2], values) if port[2] else 1
    except ValueError as error:
        return f"cannot evaluate the RTL width {port[2]} ({error})"
    slice_match = re.match(r"^(\d*)([a-z])\+:(\d+)$", inner)
    bit_match = re.match(r"^([a-z])$", inner)
    try:
        if slice_match:
            bits = int(slice_match.group(3)) * consts[INSTANCE_COUNT[slice_match.group(2)]]
        elif bit_match:
            bits = consts[INSTANCE_COUNT[bit_match.group(1)]]
        else:
            bits = range_bits(inner, values)
    except (KeyError, ValueError):
        return f"cannot compare {width} with the RTL width {port[2]}"
    if bits != rtl_bits:
        rtl = re.sub(r"\s+", "", port[2]) if port[2] else "one bit"
        return f"is {width} ({bits} bits) in the table but {rtl} ({rtl_bits} bits) in the RTL"
    return None


def check(modules, tables, consts, required, doc_name):
    problems = []
    covered = {}
    everywhere = [(name, port) for name, module in modules.items() for port in module["ports"]]

    for table in tables:
        caption = TOKEN_RE.fullmatch(table["caption"])
        owner = caption.group(1) if caption else None
        if owner and owner not in modules:
            problems.append(f"{doc_name}:{table['line']}: table of {owner}, which is not an RTL module")
            continue
        for cells, line in table["rows"]:
            where = f"{doc_name}:{line}: {owner or 'table in ' + repr(table['section'])}"
            if len(cells) < 2:
                problems.append(f"{where}: row without a direction")
                continue
            try:
                signals = parse_signals(cells[0])
            except ValueError as error:
                problems.append(f"{where}: cannot read the signal entry '{error}'")
                continue
            directions = [part.strip() for part in cells[1].split(",")]
            if not all(direction in DIRECTIONS.values() for direction in directions):
                problems.append(f"{where}: cannot read the direction '{cells[1]}'")
                continue
            if len(directions) not in (1, len(signals)):
                problems.append(f"{where}: {len(directions)} directions for {len(signals)} signal entries")
                continue
            for position, signal in enumerate(signals):
                direction = directions[0] if len(directions) == 1 else directions[position]
                # a table captioned with a module lists that module's ports, any other table signals between
                # units, which must be a port of some module with that direction and width
                if owner:
                    candidates = [(owner, port) for port in modules[owner]["ports"]
                                  if port[0] in expand(signal, modules[owner]["ports"])]
                else:
                    candidates = [(name, port) for name, port in everywhere if expand(signal, [port])]
                if not candidates:
                    problems.append(f"{where}: {signal['name']} is not a port of "
                                    f"{owner or 'any module'}")
                    continue
                if owner:
                    covered.setdefault(owner, set()).update(port[0] for _, port in candidates)
                    for _, port in candidates:
                        if port[1] != direction:
                            problems.append(f"{where}: {port[0]} is {direction} in the table but {port[1]} in the RTL")
                elif not any(port[1] == direction for _, port in candidates):
                    problems.append(f"{where}: {signal['name']} is {direction} in the table but no module has "
                                    f"it as {direction}")
                if signal["width"] and "*" not in signal["name"]:
                    messages = [width_problem(modules[name], port, signal["width"], consts)
                                for name, port in candidates]
                    if all(messages):
                        problems.append(f"{where}: {signal['name']} {messages[0]}")

    for name in required:
        module = modules[name]
        if name not in covered:
            problems.append(f"{module['path']}: {name} has no port table")
            continue
        for port in module["ports"]:
            if port[0] not in covered[name]:
                problems.append(f"{module['path']}: {name}.{port[0]} ({port[1]}) is missing from its table")
    return problems


def main():
    parser = argparse.ArgumentParser(description="compare the port tables of doc/design.rst with the RTL")
    parser.add_argument("--doc", default=str(ROOT / "doc/design.rst"))
    parser.add_argument("--dump", action="store_true", help="print the port lists of the RTL")
    args = parser.parse_args()

    consts = defines()
    modules = parse_rtl()
    if args.dump:
        for name, module in modules.items():
            print(f"{name} ({module['path']})")
            for port in module["ports"]:
                print(f"  {port[1]:5} {port[2] or '':24} {port[0]}")
        return 0

    tables = parse_tables(Path(args.doc))
    if not modules or not tables:
        print(f"found {len(modules)} modules and {len(tables)} port tables, so nothing was compared")
        return 1
    # every module but the checkers needs its own table
    required = [name for name, module in modules.items() if "checkers" not in module["path"].parts]
    problems = check(modules, tables, consts, required, Path(args.doc).name)
    for problem in problems:
        print(problem)
    print(f"{len(tables)} port tables, {len(required)} modules held to a complete table, {len(problems)} differences")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
