#!/usr/bin/env python3
import argparse
import re
import resource
import shutil
import subprocess
import sys
from pathlib import Path

from run import ROOT, TABLE, apply, changed_line, load_rows, suite_config

WORK = ROOT / "build/mutants/equiv"
MEMORY_LIMIT = 6 << 30
# Verilator builds a part-select that reaches past its vector with a warning, so the proofs read such a mutant
# too, and slang gives the bits outside the vector as x
SLANG_OPTIONS = "-Wno-error=range-oob"


def units(skip):
    files = []
    for name in ("rtl/cln_common.f", "rtl/cln_units.f"):
        for token in (ROOT / name).read_text().split():
            if token.startswith("+incdir+"):
                files.append("+incdir+" + str(ROOT / token[len("+incdir+"):]))
            elif token != skip:
                files.append(str(ROOT / token))
    return " ".join(files)


def limit_memory():
    resource.setrlimit(resource.RLIMIT_AS, (MEMORY_LIMIT, MEMORY_LIMIT))


def yosys(folder, log, script):
    subprocess.run(["yosys", "-q", "-l", str(folder / log), "-p", script], check=True, capture_output=True,
                   preexec_fn=limit_memory)


def netlist(module, source, name, others, folder, overrides):
    # the RAM wrappers stay black boxes, so both sides share them and their contents are not modelled
    yosys(folder, f"{name}.log", f"read_slang {SLANG_OPTIONS} --keep-hierarchy --top {module} {overrides} "
          f"{others} {source}; "
          f"hierarchy -top {module}; blackbox cln_ram*; proc; flatten; memory; opt_clean; rename {module} {name}; "
          f"write_rtlil {folder / name}.il")


def reset_values(netlist_file):
    values = {}
    cell = None
    for line in netlist_file.read_text().splitlines():
        words = line.split()
        if words[:2] in (["cell", "$adff"], ["cell", "$aldff"]):
            cell = words[2]
        elif cell and words[:2] in (["parameter", "\\ARST_VALUE"], ["connect", "\\AD"]):
            values[cell] = " ".join(words[2:])
        elif words[:1] == ["end"]:
            cell = None
    return values


def wrapper(miter):
    # holds the miter in reset for the first cycle only
    ports = re.findall(r"\n\s*wire (?:width (\d+) )?input \d+ \\(\S+)", miter.read_text())
    declared = ",\n".join(f"    input [{int(width or 1) - 1}:0] {name}" for width, name in ports)
    connected = ",\n".join(f"      .{name}({'started' if name == 'in_rst_n' else name})" for _, name in ports)
    return (f"module wrapper (\n{declared}\n);\n  reg started = 1'b0;\n\n"
            f"  always @(posedge in_clk) started <= 1'b1;\n\n  miter u_miter (\n{connected}\n  );\n"
            "endmodule\n")


def prove_after_reset(row, folder, module, cycle, overrides):
    # every flop becomes a compared output, so equal state in one cycle means equal behaviour from then on
    others = units(row["file"])
    for name, source in (("gold", ROOT / row["file"]), ("gate", folder / row["file"])):
        yosys(folder, f"{name}.log", f"read_slang {SLANG_OPTIONS} --top {module} {overrides} {others} {source}; "
              f"hierarchy -top {module}; "
              f"proc; flatten; memory; opt_clean; rename {module} {name}; write_rtlil {folder / name}.il")
    yosys(folder, "miter.log", f"read_rtlil {folder / 'gold.il'}; read_rtlil {folder / 'gate.il'}; "
          "expose -dff -shared gold gate; miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter; "
          f"hierarchy -top miter; write_rtlil {folder / 'miter.il'}")
    (folder / "wrapper.v").write_text(wrapper(folder / "miter.il"))
    yosys(folder, "smt2.log", f"read_rtlil {folder / 'miter.il'}; read_verilog {folder / 'wrapper.v'}; "
          "hierarchy -top wrapper; proc; flatten; async2sync; zinit -all; opt_clean; "
          f"write_smt2 -wires {folder / 'wrapper.smt2'}")
    result = subprocess.run(["yosys-smtbmc", "-s", "yices", "-t", f"{cycle}:{cycle + 1}", "wrapper.smt2"],
                            cwd=folder, capture_output=True, text=True, preexec_fn=limit_memory)
    (folder / "smtbmc.log").write_text(result.stdout + result.stderr)
    return f"state equal from cycle {cycle} after reset" if result.returncode == 0 else "not proved"


def escaped(name):
    return "\\" + name + " "


def guarded_wrapper(miter, register, guard, value):
    # every port and flop must match in every cycle after the first, except the register while the guard holds
    ports = re.findall(r"\n\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)", miter.read_text())
    declared = [f"    input [{int(width or 1) - 1}:0] {escaped(name)}" for width, kind, name in ports if kind == "input"]
    wires = [f"  wire [{int(width or 1) - 1}:0] {escaped(name)};" for width, kind, name in ports if kind == "output"]
    # reset is asserted in the first cycle and free from then on
    connected = []
    for _, _, name in ports:
        signal = f"started && {escaped(name)}" if name == "in_rst_n" else escaped(name)
        connected.append(f"      .{escaped(name)}({signal})")
    checks = []
    for _, kind, name in ports:
        if kind != "output" or not name.startswith("gold_"):
            continue
        port = name[len("gold_"):]
        same = f"{escaped('gold_' + port)} == {escaped('gate_' + port)}"
        if port == register:
            same = f"{same} || {escaped('gold_' + guard)} == {value}"
        checks.append(f"      assert ({same});")
    return ("module wrapper (\n" + ",\n".join(declared) + "\n);\n  reg started = 1'b0;\n\n" + "\n".join(wires) +
            f"\n\n  always @(posedge {escaped('in_clk')}) started <= 1'b1;\n\n  always @* begin\n"
            "    if (started) begin\n" + "\n".join(checks) + "\n    end\n  end\n\n  miter u_miter (\n" +
            ",\n".join(connected) + "\n  );\nendmodule\n")


def prove_induction(row, folder, module, register, guard, depth, overrides):
    # k-induction over the two modules with every flop compared, so the proof holds for every cycle after reset
    name, _, value = guard.partition("=")
    others = units(row["file"])
    for side, source in (("gold", ROOT / row["file"]), ("gate", folder / row["file"])):
        yosys(folder, f"{side}.log", f"read_slang {SLANG_OPTIONS} --top {module} {overrides} {others} {source}; "
              f"hierarchy -top {module}; "
              f"proc; flatten; memory; opt_clean; rename {module} {side}; write_rtlil {folder / side}.il")
    yosys(folder, "miter.log", f"read_rtlil {folder / 'gold.il'}; read_rtlil {folder / 'gate.il'}; "
          "expose -dff -shared gold gate; miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter; "
          f"hierarchy -top miter; write_rtlil {folder / 'miter.il'}")
    # a register or guard that is no flop of the miter would make the check compare nothing or read a free wire
    outputs = set(re.findall(r"\n\s*wire (?:width \d+ )?output \d+ \\gold_(\S+)", (folder / "miter.il").read_text()))
    missing = [flop for flop in (register, name) if flop and flop not in outputs]
    if missing:
        return f"not proved, no flop named {' '.join(missing)}"
    (folder / "wrapper.sv").write_text(guarded_wrapper(folder / "miter.il", register, name, value))
    yosys(folder, "smt2.log", f"read_rtlil {folder / 'miter.il'}; read_verilog -formal {folder / 'wrapper.sv'}; "
          "hierarchy -top wrapper; proc; flatten; async2sync; zinit -all; opt_clean; "
          f"write_smt2 -wires {folder / 'wrapper.smt2'}")
    for step, options in (("base", []), ("induction", ["-i"])):
        result = subprocess.run(["yosys-smtbmc", "-s", "yices", *options, "-t", str(depth), "wrapper.smt2"],
                                cwd=folder, capture_output=True, text=True, preexec_fn=limit_memory)
        (folder / f"smtbmc_{step}.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0:
            return f"not proved, {step} step failed"
    if register is None:
        return f"equal by {depth}-induction"
    return f"equal except {register} while {guard}, by {depth}-induction"


def prove_induction_ram_ports(row, folder, module, register, guard, depth, overrides):
    # the RAM wrappers are cut out, their inputs become compared outputs and their read data a free input that
    # both sides share. The read data is registered, so equal RAM inputs in every earlier cycle give equal read
    # data, and a free input covers every value a RAM can return.
    name, _, value = guard.partition("=")
    others = units(row["file"])
    for side, source in (("gold", ROOT / row["file"]), ("gate", folder / row["file"])):
        yosys(folder, f"{side}.log", f"read_slang {SLANG_OPTIONS} --keep-hierarchy --top {module} {overrides} "
              f"{others} {source}; "
              f"hierarchy -top {module}; blackbox cln_ram*; proc; flatten; "
              f"expose -evert -sep __ {module}/t:cln_ram*; delete =A:blackbox; "
              f"memory; opt_clean; rename {module} {side}; write_rtlil {folder / side}.il")
    yosys(folder, "miter.log", f"read_rtlil {folder / 'gold.il'}; read_rtlil {folder / 'gate.il'}; "
          "expose -dff -shared gold gate; miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter; "
          f"hierarchy -top miter; write_rtlil {folder / 'miter.il'}")
    miter = (folder / "miter.il").read_text()
    if re.search(r"cell \\cln_ram", miter):
        return "not proved, a RAM wrapper was not cut"
    outputs = set(re.findall(r"\n\s*wire (?:width \d+ )?output \d+ \\gold_(\S+)", miter))
    missing = [flop for flop in (register, name) if flop and flop not in outputs]
    if missing:
        return f"not proved, no flop named {' '.join(missing)}"
    (folder / "wrapper.sv").write_text(guarded_wrapper(folder / "miter.il", register, name, value))
    yosys(folder, "smt2.log", f"read_rtlil {folder / 'miter.il'}; read_verilog -formal {folder / 'wrapper.sv'}; "
          "hierarchy -top wrapper; proc; flatten; async2sync; zinit -all; opt_clean; "
          f"write_smt2 -wires {folder / 'wrapper.smt2'}")
    for step, options in (("base", []), ("induction", ["-i"])):
        result = subprocess.run(["yosys-smtbmc", "-s", "yices", *options, "-t", str(depth), "wrapper.smt2"],
                                cwd=folder, capture_output=True, text=True, preexec_fn=limit_memory)
        (folder / f"smtbmc_{step}.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0:
            return f"not proved, {step} step failed"
    if register is None:
        return f"equal with RAM ports compared, by {depth}-induction"
    return f"equal with RAM ports compared, except {register} while {guard}, by {depth}-induction"


def assumed_wrapper(miter, assumption):
    # the guarded wrapper with one more constraint, written over the miter's own names (gold_ flops, in_ inputs)
    text = guarded_wrapper(miter, None, "", "")
    names = set(re.findall(r"\\((?:gold|in)_\S+)", text))
    for name in sorted(names, key=len, reverse=True):
        assumption = re.sub(rf"(?<![\w\\]){re.escape(name)}(?!\w)", lambda match: escaped(match.group(0)), assumption)
    check = f"      assume ({assumption});\n"
    return text.replace("    if (started) begin\n", "    if (started) begin\n" + check, 1)


def prove_induction_assumed(row, folder, module, assumption, depth, overrides):
    # every port and flop must match while the assumption holds, which must itself be an assertion of a proof
    # of the design around the module
    others = units(row["file"])
    for side, source in (("gold", ROOT / row["file"]), ("gate", folder / row["file"])):
        yosys(folder, f"{side}.log", f"read_slang {SLANG_OPTIONS} --top {module} {overrides} {others} {source}; "
              f"hierarchy -top {module}; "
              f"proc; flatten; memory; opt_clean; rename {module} {side}; write_rtlil {folder / side}.il")
    yosys(folder, "miter.log", f"read_rtlil {folder / 'gold.il'}; read_rtlil {folder / 'gate.il'}; "
          "expose -dff -shared gold gate; miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter; "
          f"hierarchy -top miter; write_rtlil {folder / 'miter.il'}")
    miter = (folder / "miter.il").read_text()
    known = set(re.findall(r"\n\s*wire (?:width \d+ )?(?:input|output) \d+ \\(\S+)", miter))
    unknown = sorted(set(re.findall(r"\b(?:gold|in)_\w+", assumption)) - known)
    if unknown:
        return f"not proved, the assumption names {' '.join(unknown)}, which the miter does not have"
    (folder / "wrapper.sv").write_text(assumed_wrapper(folder / "miter.il", assumption))
    yosys(folder, "smt2.log", f"read_rtlil {folder / 'miter.il'}; read_verilog -formal {folder / 'wrapper.sv'}; "
          "hierarchy -top wrapper; proc; flatten; async2sync; zinit -all; opt_clean; "
          f"write_smt2 -wires {folder / 'wrapper.smt2'}")
    for step, options in (("base", []), ("induction", ["-i"])):
        result = subprocess.run(["yosys-smtbmc", "-s", "yices", *options, "-t", str(depth), "wrapper.smt2"],
                                cwd=folder, capture_output=True, text=True, preexec_fn=limit_memory)
        (folder / f"smtbmc_{step}.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0:
            return f"not proved, {step} step failed"
    return f"equal while {assumption}, by {depth}-induction"


def cut_ram_sides(row, folder, module, overrides, cuts=()):
    # every RAM wrapper becomes ports, so its inputs are compared like flops and both sides read the same data
    others = units(row["file"])
    boxes = " ".join(["cln_ram*"] + [f"{cut}*" for cut in cuts])
    everted = " ".join(f"{module}/t:{box}" for box in boxes.split())
    for side, source in (("gold", ROOT / row["file"]), ("gate", folder / row["file"])):
        yosys(folder, f"{side}.log", f"read_slang {SLANG_OPTIONS} --keep-hierarchy --top {module} {overrides} "
              f"{others} {source}; "
              f"hierarchy -top {module}; blackbox {boxes}; proc; flatten; expose -evert {everted}; "
              f"memory; dffunmap; opt_clean; rename {module} {side}; write_rtlil {folder / side}.il")


def flop_name(cell):
    # hierarchical flop name without the markers that read_slang and flatten add
    return cell.replace("$flatten", "").replace("$driver$", "").replace("\\", "")


def evert_flops(netlist_file, top):
    # each flop becomes an input that gives its state and an output that takes its next state, named after the cell
    lines = netlist_file.read_text().splitlines()
    kept = []
    ports = []
    links = []
    clocks = set()
    cell = None
    attributes = []
    for line in lines:
        words = line.split()
        if words[:1] == ["attribute"]:
            attributes.append(line)
            continue
        if words[:2] == ["cell", "$dff"]:
            cell = {"name": words[2]}
            attributes = []
            continue
        kept.extend(attributes)
        attributes = []
        if cell is not None:
            if words[:1] == ["parameter"] and words[1] == "\\WIDTH":
                cell["width"] = int(words[2])
            elif words[:1] == ["parameter"] and words[1] == "\\CLK_POLARITY":
                cell["polarity"] = words[2].lstrip("0")[-1:] or "0"
            elif words[:1] == ["connect"]:
                cell[words[1]] = line.split(None, 2)[2]
            elif words[:1] == ["end"]:
                # a second clock or a falling edge would make one step of the whole module meaningless
                clocks.add((cell["\\CLK"], cell.get("polarity", "1")))
                name = flop_name(cell["name"])
                ports.append((f"\\state:{name}", f"\\next:{name}", cell["width"]))
                links.append((cell["\\Q"], f"\\state:{name}"))
                links.append((f"\\next:{name}", cell["\\D"]))
                cell = None
            continue
        kept.append(line)
    module = kept.index(f"module \\{top}")
    close = kept.index("end", module)
    number = max([int(word) for line in kept[module:close]
                  for word in re.findall(r"^\s*wire .*(?:input|output) (\d+) ", line)], default=0)
    declared = []
    for state, next_state, width in ports:
        declared.append(f"  wire width {width} input {number + 1} {state}")
        declared.append(f"  wire width {width} output {number + 2} {next_state}")
        number += 2
    if len({state for state, _, _ in ports}) != len(ports):
        return "two flops have the same name"
    connected = [f"  connect {target} {source}" for target, source in links]
    kept = kept[:module + 1] + declared + kept[module + 1:close] + connected + kept[close:]
    netlist_file.write_text("\n".join(kept) + "\n")
    if len(clocks) > 1 or any(polarity != "1" for _, polarity in clocks):
        return "the flops do not share one rising clock edge"
    return None


def step_outcome(cuts):
    return "next state and outputs equal" + (f" with {' '.join(cuts)} cut out" if cuts else "")


def prove_step(row, folder, module, overrides, cuts=(), solver="yices"):
    # both sides take the same state and inputs, so equal next state and outputs give equal behaviour from reset on
    cut_ram_sides(row, folder, module, overrides, cuts)
    for side in ("gold", "gate"):
        yosys(folder, f"{side}_flops.log", f"read_rtlil {folder / side}.il; async2sync; dffunmap; opt_clean; "
              f"write_rtlil {folder / side}_flops.il")
        problem = evert_flops(folder / f"{side}_flops.il", side)
        if problem:
            return f"not proved, {problem}"
    if sorted(module_ports(folder / "gold_flops.il", "gold")) != sorted(module_ports(folder / "gate_flops.il", "gate")):
        return "not proved, the two sides have different flops or ports"
    yosys(folder, "miter.log", f"read_rtlil {folder / 'gold_flops.il'}; read_rtlil {folder / 'gate_flops.il'}; "
          "select -assert-none t:$*dff* t:$ff t:$*latch* t:$mem* c:* t:$* %d; "
          "miter -equiv -flatten -make_assert gold gate miter; hierarchy -top miter; opt; "
          f"stat; write_smt2 -wires {folder / 'miter.smt2'}")
    result = subprocess.run(["yosys-smtbmc", "-s", solver, "-t", "1", "miter.smt2"], cwd=folder,
                            capture_output=True, text=True, preexec_fn=limit_memory)
    (folder / "smtbmc.log").write_text(result.stdout + result.stderr)
    return step_outcome(cuts) if result.returncode == 0 else "not proved"


def module_ports(netlist_file, top):
    lines = netlist_file.read_text().splitlines()
    start = lines.index(f"module \\{top}")
    ports = []
    for line in lines[start:lines.index("end", start)]:
        found = re.match(r"\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$", line)
        if found:
            ports.append((found.group(3), found.group(2), int(found.group(1) or 1)))
    return ports


def flops_named(flops, name):
    # a name matches every flop with that last name, and every bit that read_slang keeps as a flop of its own
    bases = {flop: re.sub(r"\[\d+:\d+\]$", "", flop) for flop in flops}
    return [flop for flop in flops if bases[flop] == name or bases[flop].endswith("." + name)]


def entry_width(text):
    # NAME/WIDTH reads the flop as entries of WIDTH bits, entry 0 in the lowest bits
    name, _, width = text.partition("/")
    if not width:
        return name, 0
    return (name, int(width)) if width.isdigit() and int(width) > 0 else (name, None)


def guard_terms(guard, flops, widths, side, entry=None):
    # each term names one or more flops by their last name, and every one of them must equal a value or a flop.
    # A term NAME/WIDTH=VALUE compares the given entry of a single flop
    terms = []
    for term in guard.split(","):
        target, _, value = term.partition("=")
        name, width = entry_width(target)
        matched = flops_named(flops, name)
        if not matched or not value or width is None:
            return None
        if value.isdigit():
            other = value
        elif len(flops_named(flops, value)) == 1:
            other = escaped(side + flops_named(flops, value)[0])
        else:
            return None
        if width:
            if entry is None or len(matched) != 1 or (entry + 1) * width > widths[matched[0]]:
                return None
            terms.append(f"({escaped(side + matched[0])}[{(entry + 1) * width - 1}:{entry * width}] == {other})")
        else:
            terms += [f"({escaped(side + flop)} == {other})" for flop in matched]
    return " && ".join(terms)


def same_bits(first, second):
    # one compare of two concatenations, because a long chain of terms overflows the Verilog frontend
    return f"{{{', '.join(first)}}} == {{{', '.join(second)}}}"


def unread_groups(register, flops, widths):
    # the registers that may differ, each as its flops, and the bit range of every entry
    groups = []
    for item in register.split(","):
        name, width = entry_width(item)
        matched = flops_named(flops, name)
        if not matched or width is None:
            return None
        if width:
            if len(matched) != 1 or widths[matched[0]] % width:
                return None
            groups.append((matched[0], width, widths[matched[0]] // width))
        else:
            groups += [(flop, widths[flop], 1) for flop in matched]
    entries = {count for _, _, count in groups if count > 1}
    if len(entries) > 1 or (entries and any(count == 1 for _, _, count in groups)):
        return None
    return groups, (entries.pop() if entries else 1)


def expression(text, flops, inputs, side):
    # names in the expression are flops by their last name, or with side state: also input ports; sized
    # literals and bit selects stay as written
    unknown = []

    def replace(match):
        word = match.group(0)
        if side == "state:" and word in inputs:
            return escaped(word)
        found = flops_named(flops, word)
        if len(found) == 1:
            return escaped(side + found[0])
        unknown.append(word)
        return word

    result = re.sub(r"(?<!['\w.$\\])[A-Za-z_][\w.$]*", replace, text)
    return (None, unknown) if unknown else (result, [])


def unread_wrapper(ports, register, guard, invariant=None, assumption=None):
    # the registers keep their own state on each side, and may differ only while the guard holds on the shared
    # state, for each entry on its own when the registers are read as entries
    flops = [name[len("state:"):] for name, kind, _ in ports if name.startswith("state:")]
    widths = {name[len("state:"):]: width for name, kind, width in ports if name.startswith("state:")}
    found = unread_groups(register, flops, widths)
    if found is None or ("rst_n", "input", 1) not in ports:
        return None, "no rst_n input, or no flop matches a register of " + register
    groups, entries = found
    split = sorted({flop for flop, _, _ in groups})
    named = [entry_width(term.partition("=")[0])[0] for term in guard.split(",")]
    named += [term.partition("=")[2] for term in guard.split(",")]
    if any(flops_named(split, name) for name in named):
        return None, "the guard names a register that may differ"
    inputs = {name for name, kind, _ in ports if kind == "input" and not name.startswith("state:")}
    conditions = {}
    for key, text, side in (("invariant", invariant, "state:"), ("invariant_after", invariant, "gold.next:"),
                            ("assumption", assumption, "state:")):
        if text is None:
            continue
        result, unknown = expression(text, flops, inputs if key == "assumption" else set(), side)
        if result is None:
            return None, f"the {key.split('_')[0]} names {' '.join(unknown)}, which is no single flop or input"
        if any(flops_named(split, word) for word in re.findall(r"[A-Za-z_][\w.$]*", text)):
            return None, f"the {key.split('_')[0]} names a register that may differ"
        conditions[key] = result

    def entry_bits(prefix, entry):
        bits = []
        for flop, width, count in groups:
            if count == 1:
                bits.append(escaped(prefix + flop))
            else:
                bits.append(f"{escaped(prefix + flop)}[{(entry + 1) * width - 1}:{entry * width}]")
        return bits

    ports_in = [(name, width) for name, kind, width in ports if kind == "input"]
    ports_in += [("gate.state:" + flop, width) for name, kind, width in ports for flop in split
                 if name == "state:" + flop]
    outputs = [(name, width) for name, kind, width in ports if kind == "output"]
    lines = ["module wrapper ("]
    lines.append(",\n".join(f"    input [{width - 1}:0] {escaped(name)}" for name, width in ports_in))
    lines.append(");")
    for side in ("gold", "gate"):
        lines += [f"  wire [{width - 1}:0] {escaped(side + '.' + name)};" for name, width in outputs]
    for side in ("gold", "gate"):
        connected = []
        for name, kind, _ in ports:
            if kind == "output":
                signal = escaped(side + "." + name)
            elif side == "gate" and name[len("state:"):] in split:
                signal = escaped("gate." + name)
            else:
                signal = escaped(name)
            connected.append(f"      .{escaped(name)}({signal})")
        lines.append(f"  {side} u_{side} (\n" + ",\n".join(connected) + "\n  );")
    kept = [name for name, _ in outputs if name[len("next:"):] not in split]
    same_kept = same_bits([escaped("gold." + name) for name in kept], [escaped("gate." + name) for name in kept])
    lines.append("  always @* begin")
    # a cycle in reset starts from any state, so power-up values are covered too
    for entry in range(entries):
        index = entry if entries > 1 else None
        now = guard_terms(guard, flops, widths, "state:", index)
        after = guard_terms(guard, flops, widths, "gold.next:", index)
        if now is None or after is None:
            return None, f"no flop matches a term of {guard}, or a term reads entries that no register has"
        same_now = same_bits(entry_bits("state:", entry), entry_bits("gate.state:", entry))
        same_after = same_bits(entry_bits("gold.next:", entry), entry_bits("gate.next:", entry))
        lines.append(f"    assume (!{escaped('rst_n')} || ({same_now}) || ({now}));")
        lines.append(f"    assert (({same_after}) || ({after}));")
    # the invariant holds before the step and after it, so it holds in every cycle after reset
    if invariant is not None:
        lines.append(f"    assume (!{escaped('rst_n')} || ({conditions['invariant']}));")
        lines.append(f"    assert ({conditions['invariant_after']});")
    if assumption is not None:
        lines.append(f"    assume (!{escaped('rst_n')} || ({conditions['assumption']}));")
    lines.append(f"    assert ({same_kept});")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", None


def unread_outcome(cuts, register, guard, invariant=None, assumption=None):
    text = f"{step_outcome(cuts)}, except {register} while {guard}"
    if invariant is not None:
        text += f", keeping {invariant}"
    if assumption is not None:
        text += f", assuming {assumption}"
    return text


def prove_step_unread(row, folder, module, register, guard, overrides, cuts=(), solver="yices", invariant=None,
                      assumption=None):
    # the shared state must hold the registers equal or the guard, and one step must keep it so
    cut_ram_sides(row, folder, module, overrides, cuts)
    for side in ("gold", "gate"):
        # undefined bits become 0 on both sides, or the solver would choose them for each side on its own
        yosys(folder, f"{side}_flops.log", f"read_rtlil {folder / side}.il; async2sync; dffunmap; "
              f"setundef -undriven -zero; opt_clean; write_rtlil {folder / side}_flops.il")
        problem = evert_flops(folder / f"{side}_flops.il", side)
        if problem:
            return f"not proved, {problem}"
    ports = module_ports(folder / "gold_flops.il", "gold")
    if sorted(ports) != sorted(module_ports(folder / "gate_flops.il", "gate")):
        return "not proved, the two sides have different flops or ports"
    text, problem = unread_wrapper(ports, register, guard, invariant, assumption)
    if text is None:
        return f"not proved, {problem}"
    (folder / "wrapper.sv").write_text(text)
    yosys(folder, "wrapper.log", f"read_rtlil {folder / 'gold_flops.il'}; read_rtlil {folder / 'gate_flops.il'}; "
          "select -assert-none t:$*dff* t:$ff t:$*latch* t:$mem* c:* t:$* %d; "
          f"read_verilog -formal {folder / 'wrapper.sv'}; hierarchy -top wrapper; proc; flatten; async2sync; opt; "
          f"stat; write_smt2 -wires {folder / 'wrapper.smt2'}")
    result = subprocess.run(["yosys-smtbmc", "-s", solver, "-t", "1", "--dump-vcd", "trace.vcd", "wrapper.smt2"],
                            cwd=folder, capture_output=True, text=True, preexec_fn=limit_memory)
    (folder / "smtbmc.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return "not proved"
    return unread_outcome(cuts, register, guard, invariant, assumption)


def slang_errors(folder, config):
    parameters = [f"-G{name}={value}" for name, value in config.PARAMETERS.items()]
    defines = [f"-D{name}={value}" for name, value in config.DEFINES.items()]
    filelists = [option for filelist in config.FILELISTS for option in ("-f", filelist)]
    result = subprocess.run(["slang", "--top", config.TOPLEVEL, *parameters, *defines, *filelists,
                             *config.SOURCES], cwd=folder, capture_output=True, text=True, preexec_fn=limit_memory)
    output = result.stdout + result.stderr
    errors = [line for line in output.splitlines() if re.search(r"(^|: )error: ", line)]
    return result.returncode, errors, output


def check_elaboration(row, message):
    # slang elaborates the suite's design twice, unchanged and with the row applied to a copy of rtl/
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    problem = apply(row, folder)
    if problem:
        return problem
    config = suite_config(row["suite"])
    if config is None:
        return f"not proved, no suite {row['suite']}"
    status, errors, output = slang_errors(ROOT, config)
    (folder / "unchanged.log").write_text(output)
    if status != 0 or errors:
        return "not proved, the unchanged design does not elaborate"
    status, errors, output = slang_errors(folder, config)
    (folder / "slang.log").write_text(output)
    if status == 0 and not errors:
        return "not proved, the mutant elaborates"

    # every error must stand on the changed line, so no other build problem hides behind the expected one
    location = f"{row['file']}:{changed_line(ROOT / row['file'], folder / row['file'])}:"
    elsewhere = [line for line in errors if not line.startswith(location)]
    if elsewhere:
        return f"not proved, an error off the changed line: {elsewhere[0]}"
    if not any(line.split(": error: ", 1)[1] == message for line in errors):
        return f"not proved, other errors: {'; '.join(line.split(': error: ', 1)[1] for line in errors)}"
    return f"does not elaborate, {message}"


def prove(row, after_reset=None, parameters=(), induction=None, unread=(None, "="), ram_ports=False,
          assumption=None, step=False, top=None, cuts=(), solver="yices", invariant=None):
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    (folder / Path(row["file"]).parent).mkdir(parents=True)
    shutil.copy2(ROOT / row["file"], folder / row["file"])
    problem = apply(row, folder)
    if problem:
        return problem
    module = Path(row["file"]).stem
    overrides = " ".join(f"-G {parameter}" for parameter in parameters)
    if after_reset is not None:
        return prove_after_reset(row, folder, top or module, after_reset, overrides)
    if induction is not None and assumption is not None:
        return prove_induction_assumed(row, folder, module, assumption, induction, overrides)
    if induction is not None and ram_ports:
        return prove_induction_ram_ports(row, folder, module, unread[0], unread[1], induction, overrides)
    if step and unread[0]:
        return prove_step_unread(row, folder, top or module, unread[0], unread[1], overrides, cuts, solver,
                                 invariant, assumption)
    if step:
        return prove_step(row, folder, top or module, overrides, cuts, solver)
    if induction is not None:
        return prove_induction(row, folder, module, unread[0], unread[1], induction, overrides)
    others = units(row["file"])
    netlist(module, ROOT / row["file"], "gold", others, folder, overrides)
    netlist(module, folder / row["file"], "gate", others, folder, overrides)
    # eqy passes a changed reset value of an asynchronously reset flop, so such a row is left to --after-reset
    if reset_values(folder / "gold.il") != reset_values(folder / "gate.il"):
        return "not proved, a reset value differs"
    (folder / "equiv.eqy").write_text(
        f"[gold]\nread_rtlil {folder / 'gold.il'}\nrename gold {module}\n\n"
        f"[gate]\nread_rtlil {folder / 'gate.il'}\nrename gate {module}\n\n"
        # the sby strategy checks every partition, registers included, by bounded model checking with a solver
        "[strategy sby]\nuse sby\ndepth 4\nengine smtbmc yices\n")
    result = subprocess.run(["eqy", "-f", "-j", "4", "-d", str(folder / "eqy"), str(folder / "equiv.eqy")],
                            capture_output=True, text=True, preexec_fn=limit_memory)
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser(description="prove a mutant row equivalent to the module that holds it, or show that it does not elaborate")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--after-reset", type=int, metavar="CYCLE",
                        help="instead prove the module state equal in this cycle after a reset, for any inputs")
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE",
                        help="override a parameter of the module on both sides, as a reduced build sets it")
    parser.add_argument("--induction", type=int, metavar="DEPTH",
                        help="instead prove by k-induction that every port and flop of the two modules matches in "
                        "every cycle after reset")
    parser.add_argument("--unread", nargs=2, default=(None, "="), metavar=("REGISTER", "FLOP=VALUE"),
                        help="with --induction or --step, let the register differ while the flop holds the value, "
                        "as a reset value that is never read does. With --step, REGISTER may list several registers "
                        "separated by commas, which may differ while every comma-separated term FLOP=VALUE or "
                        "FLOP=FLOP of the guard holds. NAME/WIDTH reads a register or a guard flop as entries of "
                        "WIDTH bits, entry 0 in the lowest bits, and then each entry of the registers may differ "
                        "while the guard holds on the same entry of every such flop")
    parser.add_argument("--ram-ports", action="store_true",
                        help="with --induction, cut out the RAM wrappers and compare their inputs on both sides")
    parser.add_argument("--assume", metavar="EXPRESSION",
                        help="with --induction, compare the two modules only while this Verilog expression over "
                        "gold_FLOP and in_INPUT names holds, an assertion of another proof. With --step and "
                        "--unread, hold this Verilog expression over flops (by their last name) and input ports in "
                        "the step, a rule of the design around the module that a checker or proof asserts")
    parser.add_argument("--invariant", metavar="EXPRESSION",
                        help="with --step and --unread, hold this Verilog expression over flops (by their last name) "
                        "before the step and prove it after the step and after reset, so it holds in every cycle")
    parser.add_argument("--step", action="store_true",
                        help="instead prove that from the same state and inputs the two modules reach the same next "
                        "state and outputs, with the RAM wrappers cut out and their read data shared")
    parser.add_argument("--elaborate", metavar="MESSAGE",
                        help="instead show that slang stops on the row's suite design with this error and no "
                        "other, each at the changed line")
    parser.add_argument("--top", metavar="MODULE",
                        help="with --step or --after-reset, compare this module, which holds the changed one, instead of the "
                        "changed one")
    parser.add_argument("--cut", action="append", default=[], metavar="MODULE",
                        help="with --step, also cut out every instance of this module, so its inputs are compared and "
                        "both sides share its outputs")
    parser.add_argument("--solver", default="yices", choices=("yices", "bitwuzla", "boolector", "z3"),
                        help="with --step, the solver that yosys-smtbmc runs")
    args = parser.parse_args()
    if (args.cut or args.solver != "yices") and not args.step:
        parser.error("--cut and --solver need --step")
    if args.step and (args.invariant or args.assume) and not args.unread[0]:
        parser.error("--invariant and --assume with --step need --unread")
    if args.invariant and not args.step:
        parser.error("--invariant needs --step")
    rows = {row["id"]: row for row in load_rows(TABLE)}
    unknown = [name for name in args.ids if name not in rows]
    if unknown:
        print(f"unknown rows: {' '.join(unknown)}")
        return 1
    if args.elaborate is not None:
        outcomes = {name: check_elaboration(rows[name], args.elaborate) for name in args.ids}
    else:
        outcomes = {name: prove(rows[name], args.after_reset, args.parameter, args.induction, args.unread,
                                args.ram_ports, args.assume, args.step, args.top, args.cut, args.solver,
                                args.invariant)
                    for name in args.ids}
    for name, outcome in outcomes.items():
        print(f"{name}\t{rows[name]['file']}\t{outcome}")
    return 0 if all(not outcome.startswith("not proved") and outcome != "line gone" for outcome in outcomes.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
