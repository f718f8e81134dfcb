#!/usr/bin/env python3
"""Summary of syn/synth.sh: cells, area, flops and macros per unit, worst setup slack and
its path, run time and peak memory per Yosys process, the flop arrays above 4,096 bits and
the commit measured. Any missing report, section or unparsed line fails the run."""

import re
import sys
from collections import defaultdict
from pathlib import Path

COUNT = re.compile(r"^\s+(\d+)\s+(\S+)( +)(\S.*?)\s*$")
CHIP_AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)$")
SKIPPED = re.compile(
    r"^(\s*|\d+\. Printing statistics\.|\s+\+-+Local Count, excluding submodules\."
    r"|\s+\|\s+\+-Local Area, excluding submodules\.|\s+\|\s+\|\s*"
    r"|\s+of which used for sequential elements: .*)$"
)
MACRO = re.compile(r"^fake(ram|regfile)")
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)")
FLOP_INSTANCE = re.compile(r"^\s+((?:DFF|SDF|ASYNC_DFF|DHL|DLL)\S*)\s+\S+\s+\($")
FLOP_OUTPUT = re.compile(r"^\s+\.QN?\((.*?)\s*\),?$")
ARRAY_BITS = 4096
NUMBERS = ("wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
           "memories", "memory bits", "processes")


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
        elif label in NUMBERS:
            kind = None
        else:
            fail("line %d of the synthesis statistics does not parse: %r" % (number, line))
    if not modules:
        fail("the synthesis statistics hold no module")
    for name, module in modules.items():
        if module["area"] is None:
            fail("module %s has no chip area line" % name)
        if module["cells"] is None and module["types"]:
            fail("module %s has no cell count line" % name)
        module["cells"] = module["cells"] or 0
    return modules


def totals(modules, name):
    """Cells, area, flops, macros and macro area of one module with everything below it.
    The macro area comes from the size column, the area of all cells of a type."""
    module = modules[name]
    # the chip area line is exact, while the size column has three significant digits
    figures = [module["cells"], module["area"], 0, 0, 0.0]
    for kind, (count, size) in module["types"].items():
        if FLOP.match(kind):
            figures[2] += count
        if MACRO.match(kind):
            figures[3] += count
            figures[4] += size
    for sub, (count, _) in module["submodules"].items():
        if sub not in modules:
            fail("module %s instantiates %s, which has no statistics" % (name, sub))
        below = totals(modules, sub)
        for index in range(5):
            figures[index] += count * below[index]
    return figures


def below(modules, name):
    """The module and every module under it."""
    found = [name]
    for sub in modules[name]["submodules"]:
        if sub in modules:
            found.extend(below(modules, sub))
    return found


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
    if "== before buffering" not in lines:
        fail("timing report section 'before buffering' is missing")
    before = lines.index("== before buffering")
    found = re.match(r"^worst slack max (-?[0-9.]+)$", lines[before + 1]) if before + 1 < len(lines) else None
    if not found:
        fail("the slack before buffering does not parse")
    unbuffered = float(found.group(1))
    totals = lines.index("== totals")
    slack = None
    for line in lines[totals:]:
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
    return unbuffered, slack, group.group(4), failing


def unit_slacks(lines):
    """Rows of the per-unit section: slack, levels, endpoints and path."""
    if "== worst slack per unit" not in lines or "== end" not in lines:
        fail("timing report section 'worst slack per unit' is missing")
    start = lines.index("== worst slack per unit") + 2
    rows = []
    for line in lines[start:lines.index("== end")]:
        row = re.match(r"^\s*(-?[0-9.]+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\S.*)$", line)
        if not row:
            fail("unit slack line does not parse: %r" % line)
        rows.append((float(row.group(1)), int(row.group(2)), int(row.group(3)), int(row.group(4)),
                     row.group(5)))
    if not rows:
        fail("the unit slack section is empty")
    return rows


def file_name(module):
    return re.sub(r"[$.\[\]]", "_", module)


def netlist_files(out, modules, name):
    """Netlist files of a module and of every module under it."""
    files = []
    for module in dict.fromkeys(below(modules, name)):
        path = out / "netlist" / (file_name(module) + ".v")
        if not path.is_file():
            fail("no netlist file %s for %s" % (path, module))
        files.append(str(path))
    return files


def flop_arrays(out, modules, name):
    """Flop bits per array of one mapped module, the array being the net name of each flop
    output with the indices of its last part removed. A flop whose output net has a
    generated name counts under "(unnamed)". The count must match the statistics."""
    arrays = defaultdict(int)
    lines = read(out / "netlist" / (file_name(name) + ".v"))
    kind = None
    for line in lines:
        if kind is None:
            found = FLOP_INSTANCE.match(line)
            if found:
                kind = found.group(1)
            continue
        found = FLOP_OUTPUT.match(line)
        if found:
            net = found.group(1).lstrip("\\")
            head, _, last = net.rpartition(".")
            last = re.sub(r"(\s*\[[0-9]+\])+$", "", last.strip()) or "(unconnected)"
            group = (head + "." if head else "") + last
            if re.match(r"^_[0-9]+_$", group):
                group = "(unnamed)"
            arrays[group] += 1
            kind = None
        elif line.strip() == ");":
            fail("flop in %s without a Q or QN connection" % name)
    stated = sum(count for kind, (count, _) in modules[name]["types"].items() if FLOP.match(kind))
    if sum(arrays.values()) != stated:
        fail("%s: %d flops in the netlist against %d in the statistics"
             % (name, sum(arrays.values()), stated))
    return arrays


def main():
    # helper modes of syn/synth.sh: the modules under the top, and the netlist files of one
    if len(sys.argv) == 4 and sys.argv[1] in ("--children", "--files"):
        out, name = Path(sys.argv[2]), sys.argv[3]
        modules = module_stats(read(out / "synth_stat.txt"))
        if name not in modules:
            fail("no statistics for %s" % name)
        if sys.argv[1] == "--children":
            children = [sub for sub in modules[name]["submodules"] if sub in modules]
            if not children:
                fail("%s has no mapped module under it" % name)
            print("\n".join(children))
        else:
            print(" ".join(netlist_files(out, modules, name)))
        return

    if len(sys.argv) != 3:
        fail("usage: summary.py output-folder design")
    out, design = Path(sys.argv[1]), sys.argv[2]
    commit = read(out / "commit.txt")
    if not commit or not re.match(r"^[0-9a-f]{40}$", commit[0]):
        fail("commit.txt does not parse")
    modules = module_stats(read(out / "synth_stat.txt"))
    if design not in modules:
        fail("no statistics for %s" % design)
    units = [line for line in read(out / "units.txt") if line]
    timed = [line for line in read(out / "timed.txt") if line]
    top = modules[design]

    print("commit %s%s" % (commit[0], ", with changes in rtl/" if len(commit) > 1 else ""))
    print("%-10s %9s %10s %11s %8s %7s %8s %7s" % ("unit", "instances", "cells", "area um2", "flops",
                                                  "macros", "yosys min", "peak GB"))
    rows = defaultdict(lambda: [0, 0, 0.0, 0, 0, 0.0, 0.0])
    for name, (count, _) in top["submodules"].items():
        if name not in modules:
            continue
        figures = totals(modules, name)
        row = rows[name.split("$", 1)[0]]
        row[0] += count
        for index in range(4):
            row[index + 1] += count * figures[index]
        # mapping time of the unit and of every kept unit below it
        for unit in set(below(modules, name)) & set(units):
            seconds, memory = time_figures(out / "time" / file_name(unit))
            row[5] += seconds / 60
            row[6] = max(row[6], memory)
    glue = totals(modules, design)
    for name in sorted(rows):
        row = rows[name]
        print("%-10s %9d %10d %11.0f %8d %7d %8.0f %7.1f" % (name, *row))
        for index in range(4):
            glue[index] -= row[index + 1]
    seconds, memory = time_figures(out / "time" / file_name(design))
    print("%-10s %9s %10d %11.0f %8d %7d %8.0f %7.1f" % ("top glue" if rows else design, "", glue[0], glue[1],
                                                        glue[2], glue[3], seconds / 60, memory))
    cells, area, flops, macros, macro_area = totals(modules, design)
    print("%-10s %9s %10d %11.0f %8d %7d" % ("total", "", cells, area, flops, macros))
    print("macros %d, macro area %.0f um2, standard cells %d, standard cell area %.0f um2"
          % (macros, macro_area, cells - macros, area - macro_area))

    # each timed module: 2.5 ns, slow corner, no wire load, ideal clock, nets buffered by
    # gain, and the port budgets of syn/constraints.sdc
    worst = None
    for name in timed:
        lines = read(out / "timing" / (file_name(name) + ".log"))
        unbuffered, slack, group, failing = timing(lines)
        seconds, memory = time_figures(out / "time" / ("timing_" + file_name(name)))
        print("timed %s: worst setup slack %.1f ps (%.1f ps before buffering), %.0f min, peak memory %.1f GB"
              % (name, slack, unbuffered, seconds / 60, memory))
        print("  worst register group %s" % group)
        print("  failing register groups %d" % len(failing))
        for line in failing:
            print("    " + line.strip())
        print("  worst setup slack per instance (ps, logic levels, widest fanout, endpoints, path):")
        for unit_slack, levels, fanout, count, path in unit_slacks(lines):
            print("    %9.1f %4d %6d %8d  %s" % (unit_slack, levels, fanout, count, path))
        if worst is None or slack < worst[0]:
            worst = (slack, name)
    print("worst setup slack %.1f ps in %s" % worst)
    missed = worst[0] < 0

    # arrays in flops above the macro limit, one line per mapped module that holds them
    print("flop arrays above %d bits (module: array bits):" % ARRAY_BITS)
    large = 0
    for name in dict.fromkeys(below(modules, design)):
        for group, bits in sorted(flop_arrays(out, modules, name).items()):
            if bits > ARRAY_BITS:
                print("  %s: %s %d" % (name, group, bits))
                large += 1
    if large == 0:
        print("  none")

    for step in ("elaboration", "statistics"):
        seconds, memory = time_figures(out / "time" / step)
        print("%s %.0f min, peak memory %.1f GB" % (step, seconds / 60, memory))

    # a negative slack anywhere fails the run, after the whole summary is written
    if missed:
        print("result: fails, negative setup slack in %s" % worst[1])
        sys.exit(1)
    print("result: meets 2.5 ns in every timed unit")


if __name__ == "__main__":
    main()
