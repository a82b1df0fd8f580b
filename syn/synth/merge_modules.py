#!/usr/bin/env python3
# slang gives every instance its own module, so the four engines and their
# array cells would each go through ABC on their own. A copy whose text matches
# an earlier one, up to the numbers of generated names, is dropped and its
# instances take the earlier module.

import re
import sys

CELL = re.compile(r"^  cell (\S+) (\S+)$")
GENERATED_NUMBER = re.compile(r"\$(\d+)")


def read_blocks(lines):
    preamble = []
    blocks = []
    attributes = []
    block = None
    for line in lines:
        if block is not None:
            block["body"].append(line)
            if line == "end":
                blocks.append(block)
                block = None
        elif line.startswith("attribute "):
            attributes.append(line)
        elif line.startswith("module "):
            block = {"name": line.split(" ", 1)[1], "attributes": attributes, "body": [line]}
            attributes = []
        else:
            preamble.extend(attributes)
            attributes = []
            preamble.append(line)
    if block is not None or attributes:
        raise SystemExit("merge_modules: unterminated module")
    return preamble, blocks


def depth(name):
    if "$" not in name:
        return -1
    return name.split("$", 1)[1].count(".")


def normalize(block):
    numbers = {}

    def renumber(match):
        return "$#%d" % numbers.setdefault(match.group(1), len(numbers))

    text = "\n".join(block["attributes"] + block["body"][1:])
    return GENERATED_NUMBER.sub(renumber, text)


def main():
    source, destination = sys.argv[1:3]
    with open(source) as handle:
        lines = handle.read().split("\n")
    preamble, blocks = read_blocks(lines)

    # children before parents, so that a parent compares with merged child types
    replacement = {}
    kept = {}
    dropped = set()
    for block in sorted(blocks, key=lambda block: -depth(block["name"])):
        for index, line in enumerate(block["body"]):
            match = CELL.match(line)
            if match and match.group(1) in replacement:
                block["body"][index] = "  cell %s %s" % (replacement[match.group(1)], match.group(2))
        if "$" not in block["name"]:
            continue
        base = block["name"].split("$", 1)[0]
        key = (base, normalize(block))
        if key in kept:
            replacement[block["name"]] = kept[key]
            dropped.add(block["name"])
        else:
            kept[key] = block["name"]

    with open(destination, "w") as handle:
        for line in preamble:
            if line:
                handle.write(line + "\n")
        for block in blocks:
            if block["name"] in dropped:
                continue
            for line in block["attributes"] + block["body"]:
                handle.write(line + "\n")

    print("merge_modules: %d modules, %d merged into %d" % (len(blocks), len(dropped), len(set(replacement.values()))))


if __name__ == "__main__":
    main()
