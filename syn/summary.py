#!/usr/bin/env python3
"""Summary of make synth: cells and area per unit, macros, worst setup slack, run time
and peak memory. Any missing report, section or unparsed line fails the run."""

import re
import sys
from pathlib import Path

COUNT = re.compile(r"^\s+(\d+)\s+(\S+)( +)(\S.*?)\s*$")
CHIP_AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([0-9.]+)$")
SKIPPED = re.compile(
    r"^(\s*|\s+\+-+Local Count, excluding submodules\.|\s+\|\s+\+-Local Area, excluding submodules\."
    r"|\s+\|\s+\|\s*|\s+of which used for sequential elements: .*)$"
)
MACRO = re.compile(r"^fake(ram|regfile)")


def fail(message):
    sys.exit("synth summary: " + message)


def read(path):
    if not path.is_file():
        fail("%s is missing" % path)
    return path.read_text().splitlines()


def module_stats(lines):
    """Local cells, area and submodules of every module section of a yosys stat report."""
    modules = {}
    name = None
    for number, line in enumerate(lines, 1):
        heading = re.match(r"^=== (.+) ===$", line)
        if heading:
            name = heading.group(1).lstrip("\\")
            if name == "design hierarchy":
                break
            modules[name] = {"cells": None, "area": None, "types": {}, "submodules": {}}
            kind = None
            continue
        if name is None or SKIPPED.match(line):
            continue
        module = modules[name]
        area = CHIP_AREA.match(line)
        if area:
            module["area"] = float(area.group(2))
            continue
        count = COUNT.match(line)
        if not count:
            fail("line %d of the synthesis statistics does not parse: %r" % (number, line))
        value, size, label = int(count.group(1)), count.group(2), count.group(4)
        listed = len(count.group(3)) > 1
        if label == "cells":
            module["cells"] = value
            kind = "types"
        elif label == "submodules":
            kind = "submodules"
        elif listed:
            if kind is None:
                fail("line %d names a cell outside a list: %r" % (number, line))
            module[kind][label.lstrip("\\")] = (value, 0.0 if size == "-" else float(size))
        elif label in ("wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
                       "memories", "memory bits", "processes"):
            kind = None
        else:
            fail("line %d of the synthesis statistics does not parse: %r" % (number, line))
    for name, module in modules.items():
        if module["area"] is None:
            fail("module %s has no chip area line" % name)
        if module["cells"] is None and module["types"]:
            fail("module %s has no cell count line" % name)
        module["cells"] = module["cells"] or 0
    return modules


def totals(modules, name):
    """Cells, area, macro count and macro area of one module with everything below it."""
    module = modules[name]
    cells, area = module["cells"], module["area"]
    macros, macro_area = 0, 0.0
    for kind, (count, size) in module["types"].items():
        if MACRO.match(kind):
            macros += count
            macro_area += size
    for sub, (count, _) in module["submodules"].items():
        if sub not in modules:
            fail("module %s instantiates %s, which has no statistics" % (name, sub))
        below = totals(modules, sub)
        cells += count * below[0]
        area += count * below[1]
        macros += count * below[2]
        macro_area += count * below[3]
    return cells, area, macros, macro_area


def time_figures(path):
    text = "\n".join(read(path))
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not (elapsed and memory and status):
        fail("%s does not parse" % path)
    if status.group(1) != "0":
        fail("%s reports exit status %s" % (path, status.group(1)))
    seconds = 0.0
    for part in elapsed.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(memory.group(1)) / 1048576.0


def timing(lines):
    for section in ("worst register groups", "worst register to register groups", "worst input groups",
                    "worst output groups", "worst endpoints", "totals"):
        if "== " + section not in lines:
            fail("timing report section '%s' is missing" % section)
    slack = None
    for line in lines:
        found = re.match(r"^worst slack max (-?[0-9.]+)$", line)
        if found:
            slack = float(found.group(1))
    if slack is None:
        fail("the timing report has no worst slack line")
    start = lines.index("== worst register groups") + 2
    worst = lines[start] if start < len(lines) else ""
    group = re.match(r"^\s*(-?[0-9.]+)\s+(\d+)\s+(\d+)\s+(\S.*)$", worst)
    if not group:
        fail("worst register group does not parse: %r" % worst)
    failing = []
    for line in lines[start:]:
        if line.startswith("(over the"):
            break
        if not re.match(r"^\s*-?[0-9.]+\s+\d+\s+\d+\s+\S", line):
            fail("register group line does not parse: %r" % line)
        if line.strip().startswith("-"):
            failing.append(line)
    return slack, group.group(4), failing


def main():
    if len(sys.argv) != 3:
        fail("usage: summary.py output-folder design")
    out, design = Path(sys.argv[1]), sys.argv[2]
    modules = module_stats(read(out / "reports/asap7" / design / "base/synth_stat.txt"))
    if design not in modules:
        fail("no statistics for %s" % design)
    top = modules[design]

    print("%-10s %9s %12s %12s %7s" % ("unit", "instances", "cells", "area um2", "macros"))
    for name in sorted(top["submodules"]):
        count = top["submodules"][name][0]
        cells, area, macros, _ = totals(modules, name)
        print("%-10s %9d %12d %12.0f %7d" % (name, count, count * cells, count * area, count * macros))
    glue = (top["cells"], top["area"])
    print("%-10s %9s %12d %12.0f %7s" % ("top glue", "", glue[0], glue[1], ""))
    cells, area, macros, macro_area = totals(modules, design)
    print("%-10s %9s %12d %12.0f %7d" % ("total", "", cells, area, macros))
    print("macros %d, macro area %.0f um2, standard cells %d, standard cell area %.0f um2"
          % (macros, macro_area, cells - macros, area - macro_area))

    slack, group, failing = timing(read(out / "timing.log"))
    print("worst setup slack %.1f ps (2.5 ns, slow corner, no wire load, ideal clock)" % slack)
    print("worst register group %s" % group)
    print("failing register groups %d" % len(failing))
    for line in failing:
        print("  " + line.strip())

    synth_time, synth_memory = time_figures(out / "synth.time")
    timing_time, timing_memory = time_figures(out / "timing.time")
    print("synthesis %.0f min, peak memory %.1f GB" % (synth_time / 60, synth_memory))
    print("timing %.0f min, peak memory %.1f GB" % (timing_time / 60, timing_memory))


if __name__ == "__main__":
    main()
