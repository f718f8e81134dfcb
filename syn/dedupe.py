#!/usr/bin/env python3
"""Merge the modules of an RTLIL file that differ only in name.

read_slang --keep-hierarchy gives every instance a module of its own (name$path).
Modules of one source name whose text matches, once their private ($) names are
renumbered, are merged into the first. Passes repeat until nothing merges, which
folds the hierarchy from the leaves up. A name left with one module takes the
source name back.
"""

import re
import sys
from collections import defaultdict

PRIVATE = re.compile(r"(?<![\w\\$])\$\S+")
CELL = re.compile(r"^(\s*cell\s+)(\S+)(\s+.*)$")


def read_modules(lines):
    head, modules, pending = [], [], []
    current = None
    for line in lines:
        if current is None:
            if line.startswith("module "):
                current = {"name": line.split()[1], "attrs": pending, "body": []}
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            else:
                head.extend(pending)
                pending = []
                head.append(line)
        else:
            if line.rstrip("\n") == "end":
                modules.append(current)
                current = None
            else:
                current["body"].append(line)
    if current is not None or pending:
        sys.exit("dedupe: unterminated module in input")
    return head, modules


def base_name(name):
    return name.split("$", 1)[0]


def signature(module, representative):
    names = {}

    def rename(match):
        return names.setdefault(match.group(0), "$%d" % len(names))

    parts = []
    for line in module["attrs"] + module["body"]:
        cell = CELL.match(line)
        if cell:
            # the cell type stays as written, since $and and $or are private names too
            kind = representative.get(cell.group(2), cell.group(2))
            parts.append(cell.group(1) + kind + PRIVATE.sub(rename, cell.group(3)) + "\n")
        else:
            parts.append(PRIVATE.sub(rename, line))
    return "".join(parts)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: dedupe.py input.rtlil output.rtlil")
    with open(sys.argv[1]) as source:
        head, modules = read_modules(source.readlines())

    representative = {}
    while True:
        groups = defaultdict(list)
        for module in modules:
            if module["name"] in representative:
                continue
            groups[(base_name(module["name"]), signature(module, representative))].append(module["name"])
        merged = 0
        for names in groups.values():
            for name in names[1:]:
                representative[name] = names[0]
                merged += 1
        if merged == 0:
            break

    # a source name left with one module takes that name back
    survivors = defaultdict(list)
    for module in modules:
        if module["name"] not in representative and "$" in module["name"]:
            survivors[base_name(module["name"])].append(module["name"])
    final = {}
    for base, names in survivors.items():
        if len(names) == 1:
            final[names[0]] = base
    for name, target in representative.items():
        final[name] = final.get(target, target)

    kept = 0
    with open(sys.argv[2], "w") as target:
        target.writelines(head)
        for module in modules:
            if module["name"] in representative:
                continue
            kept += 1
            target.writelines(module["attrs"])
            target.write("module %s\n" % final.get(module["name"], module["name"]))
            for line in module["body"]:
                cell = CELL.match(line)
                if cell and cell.group(2) in final:
                    line = cell.group(1) + final[cell.group(2)] + cell.group(3) + "\n"
                target.write(line)
            target.write("end\n")
    print("dedupe: %d modules, %d kept, %d merged" % (len(modules), kept, len(representative)))


if __name__ == "__main__":
    main()
