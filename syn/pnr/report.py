#!/usr/bin/env python3
"""Layout figures of each unit from the flow's reports: cells, area, utilization, worst setup
and hold slack at each corner, routed nets and router DRC count. A missing report, field or
unparsed line fails, and so does a unit that is not clean.

With --rows, checks instead that syn/pnr/units.txt lays out every unit that kb_top
instantiates, whole or by its parts, and prints the rows of the units to lay out."""

import json
import re
import subprocess
import sys
from pathlib import Path

TOP = "kb_top"
TOP_FILELIST = Path("rtl/top/kb_top.f")
UNITS = Path("syn/pnr/units.txt")
CONFIG = Path("syn/config.mk")

# the requirement, not the SDC, so that a relaxed SDC fails here
CLOCK = "clk"
CLOCK_PERIOD = 2500.0
CORNERS = {"WC": "_SS_", "BC": "_FF_"}
CELL_LIBRARY = re.compile(r"^asap7sc7p5t_([A-Z]+)_")
CHECKS = [(corner, check) for corner in CORNERS for check in ("setup", "hold")]

# commands of the SDC that take paths out of timing or change their checks
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups", "set_data_check")

SLACK = re.compile(r"^corner (\S+) (setup|hold) (-?[0-9.]+) from (\S+) to (\S+)$")
NONE = re.compile(r"^corner (\S+) (setup|hold) none$")
SCENES = re.compile(r"^scenes( .*)?$")
LIBRARY = re.compile(r"^library (\S+) (\S+)$")
CLOCK_LINE = re.compile(r"^clock (\S+) period ([0-9.]+) propagated ([01]) sources( .*)?$")
SDC = re.compile(r"^sdc (\S+) (\d+)$")
PORT = re.compile(r"^port (input|output) (\S+) min (none|-?[0-9.]+) max (none|-?[0-9.]+) shared ([01])$")
CHECK_CLEAN = re.compile(r"^check_setup clean ([01])$")
CHECK_FINDING = re.compile(r"^check_setup finding (.*)$")
PARASITICS = re.compile(r"^parasitics unannotated (\d+) partial (\d+)$")
NETS = re.compile(r"^nets (\d+) routed (\d+)$")


class UnitError(Exception):
    pass


def fail(message):
    sys.exit("pnr report: " + message)


# rows of units.txt and the RTL of kb_top

def strip_comments(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", " ", text, flags=re.S)


def modules():
    """Body of every module in the sources of kb_top, by name."""
    if not TOP_FILELIST.is_file():
        fail("%s is missing" % TOP_FILELIST)
    bodies = {}
    for line in TOP_FILELIST.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("//", "+")):
            continue
        path = Path(line)
        if not path.is_file():
            fail("%s names %s, which is missing" % (TOP_FILELIST, path))
        text = strip_comments(path.read_text())
        for match in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, flags=re.S):
            if match.group(1) in bodies:
                fail("module %s is declared twice in the sources of %s" % (match.group(1), TOP))
            bodies[match.group(1)] = match.group(2)
    if TOP not in bodies:
        fail("no module %s in the sources of %s" % (TOP, TOP_FILELIST))
    return bodies


def instances(bodies, name):
    """Modules that module name instantiates directly."""
    found = set()
    pattern = r"\b(\w+)\s*(?:#\s*\(|\w+\s*(?:\[[^\]]*\]\s*)?\()"
    for match in re.finditer(pattern, bodies[name]):
        if match.group(1) in bodies and match.group(1) != name:
            found.add(match.group(1))
    return found


def own_logic(body):
    """Always blocks, and continuous assignments, net declarations and port connections
    whose expression holds an operator, in a module body."""
    operator = re.compile(r"[-+*/%&|^~!<>?=]")
    blocks = len(re.findall(r"\balways\b", body))
    expressions = re.findall(r"\bassign\b[^=]*=([^;]*);", body)
    expressions += re.findall(r"\b(?:wire|logic)\b[^;=]*=([^;]*);", body)
    expressions += re.findall(r"\.\w+\s*\(((?:[^()]|\([^()]*\))*)\)", body)
    assigns = sum(1 for text in expressions if operator.search(re.sub(r"\[[^\]]*\]", "", text)))
    return blocks, assigns


def rows():
    """Layout rows (unit: utilization, parameters) and parts rows (unit: parts)."""
    if not UNITS.is_file():
        fail("%s is missing" % UNITS)
    layouts, parts, errors = {}, {}, []
    for number, line in enumerate(UNITS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split()
        unit = fields[0]
        where = "line %d of %s" % (number, UNITS)
        if unit in layouts or unit in parts:
            errors.append("%s repeats %s" % (where, unit))
        elif len(fields) >= 3 and fields[1] == "parts":
            parts[unit] = fields[2:]
        elif len(fields) >= 3 and fields[1].isdigit() and 0 < int(fields[1]) < 100:
            values = [] if fields[2:] == ["-"] else fields[2:]
            if not all(re.match(r"^[A-Z_]+=\S+$", value) for value in values):
                errors.append("%s has parameters that are not name=value: %r" % (where, line))
            layouts[unit] = (fields[1], values)
        else:
            errors.append("%s does not parse: %r" % (where, line))
    return layouts, parts, errors


def flow_sources(unit):
    """Sources that syn/config.mk gives the flow for a unit."""
    makefile = "include %s\nprint:\n\t@echo $(VERILOG_FILES)\n" % CONFIG
    result = subprocess.run(["make", "--no-print-directory", "-f", "-", "DESIGN_NAME=" + unit, "print"],
                            input=makefile, capture_output=True, text=True)
    if result.returncode != 0:
        fail("%s does not give the sources of %s: %s" % (CONFIG, unit, result.stderr.strip()))
    return result.stdout.split()


def check_rows(names):
    """Rows of the units named, or of every unit of kb_top, which must then all be laid out,
    whole or by their parts, with each row of use. Returns the layout rows and the errors."""
    layouts, parts, errors = rows()
    if names:
        errors += ["%s has no layout row in %s" % (name, UNITS) for name in names if name not in layouts]
        chosen = [name for name in names if name in layouts]
    else:
        bodies = modules()
        units = instances(bodies, TOP)
        if not units:
            fail("no unit instances found in %s" % TOP)
        reached = set()

        def cover(module, parent):
            reached.add(module)
            if module in layouts:
                return
            if module not in parts:
                errors.append("%s, instantiated by %s, has no row in %s" % (module, parent, UNITS))
                return
            children = instances(bodies, module)
            listed = set(parts[module])
            for part in sorted(listed - children):
                errors.append("%s names %s as a part, which it does not instantiate" % (module, part))
            for child in sorted(children - listed):
                errors.append("%s is laid out by its parts, but its part %s is not named" % (module, child))
            blocks, assigns = own_logic(bodies[module])
            if blocks or assigns:
                errors.append("%s is laid out by its parts, but has logic of its own (%d always blocks, "
                              "%d expressions with operators) that no layout holds" % (module, blocks, assigns))
            for part in sorted(listed & children):
                cover(part, module)

        for unit in sorted(units):
            cover(unit, TOP)
        for unit in sorted(set(layouts) | set(parts)):
            if unit not in reached:
                errors.append("%s has a row in %s, but is no unit or part of %s" % (unit, UNITS, TOP))
        chosen = [unit for unit in layouts if unit in reached]
    for unit in chosen:
        sources = flow_sources(unit)
        missing = [source for source in sources if not Path(source).is_file()]
        if not sources or missing:
            errors.append("%s gets no sources from %s%s" % (unit, CONFIG, (": " + " ".join(missing)) if missing else ""))
        elif not any(re.search(r"\bmodule\s+%s\b" % unit, Path(source).read_text()) for source in sources):
            errors.append("the sources that %s gives %s do not declare it" % (CONFIG, unit))
    for error in errors:
        print("pnr: " + error, file=sys.stderr)
    return {unit: layouts[unit] for unit in chosen}, errors


# reports of one layout

def metrics(path, keys):
    if not path.is_file():
        raise UnitError("%s is missing" % path)
    try:
        data = json.loads(path.read_text())
    except ValueError as error:
        raise UnitError("%s does not parse: %s" % (path, error))
    values = []
    for key in keys:
        if key not in data:
            raise UnitError("%s has no %s" % (path, key))
        if isinstance(data[key], bool) or not isinstance(data[key], (int, float)):
            raise UnitError("%s gives %s as %r, not a number" % (path, key, data[key]))
        values.append(data[key])
    return values


def violations(path):
    if not path.is_file():
        raise UnitError("%s is missing" % path)
    return sum(1 for line in path.read_text().splitlines() if line.strip().startswith("violation type:"))


def corners(path, unit, notes):
    """Slacks and net counts of corners.tcl, after every other fact in it is checked."""
    if not path.is_file():
        raise UnitError("%s is missing" % path)
    slacks, nets, scenes, libraries, clocks = {}, None, None, {}, []
    ports, commands, check_clean, findings, parasitics = [], {}, None, [], None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        def unparsed():
            raise UnitError("line %d of %s does not parse: %r" % (number, path, line))

        slack = SLACK.match(line)
        if slack:
            key = (slack.group(1), slack.group(2))
            if key not in CHECKS or key in slacks:
                raise UnitError("line %d of %s repeats or names no corner of the requirement: %r"
                                % (number, path, line))
            try:
                slacks[key] = (float(slack.group(3)), slack.group(4), slack.group(5))
            except ValueError:
                unparsed()
            continue
        empty = NONE.match(line)
        if empty:
            raise UnitError("%s has no constrained %s path at %s" % (path, empty.group(2), empty.group(1)))
        match = SCENES.match(line)
        if match and scenes is None:
            scenes = (match.group(1) or "").split()
            continue
        match = LIBRARY.match(line)
        if match:
            libraries.setdefault(match.group(1), []).append(match.group(2))
            continue
        match = CLOCK_LINE.match(line)
        if match:
            clocks.append((match.group(1), float(match.group(2)), match.group(3) == "1",
                           (match.group(4) or "").split()))
            continue
        match = SDC.match(line)
        if match:
            commands[match.group(1)] = int(match.group(2))
            continue
        match = PORT.match(line)
        if match:
            ports.append(match.groups())
            continue
        match = CHECK_CLEAN.match(line)
        if match and check_clean is None:
            check_clean = match.group(1) == "1"
            continue
        match = CHECK_FINDING.match(line)
        if match:
            findings.append(match.group(1))
            continue
        match = PARASITICS.match(line)
        if match and parasitics is None:
            parasitics = (int(match.group(1)), int(match.group(2)))
            continue
        match = NETS.match(line)
        if match and nets is None:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        unparsed()

    problems = []

    # corners at the slow and fast libraries
    if scenes is None or sorted(scenes) != sorted(CORNERS):
        problems.append("the corners are %s, not %s" % (scenes, " ".join(CORNERS)))
    for corner, mark in CORNERS.items():
        kinds = {}
        for library in libraries.get(corner, []):
            kind = CELL_LIBRARY.match(library)
            if kind:
                kinds.setdefault(kind.group(1), []).append(library)
                if mark not in library:
                    problems.append("corner %s reads %s, which is not a %s library" % (corner, library, mark.strip("_")))
        if not kinds:
            problems.append("corner %s reads no standard-cell library" % corner)
        for other in CORNERS:
            missing = set(kinds) - {CELL_LIBRARY.match(name).group(1) for name in libraries.get(other, [])
                                    if CELL_LIBRARY.match(name)}
            if missing:
                problems.append("corner %s has %s cells that corner %s lacks" % (corner, " ".join(sorted(missing)), other))

    # the stated clock, propagated through the tree
    if len(clocks) != 1:
        problems.append("%d clocks instead of one (%s)" % (len(clocks), " ".join(clock[0] for clock in clocks)))
    for name, period, propagated, sources in clocks:
        if name != CLOCK or abs(period - CLOCK_PERIOD) > 1e-3 or sources != [CLOCK]:
            problems.append("clock %s of %.4f ps on %s, not %s of %.1f ps on port %s"
                            % (name, period, " ".join(sources) or "nothing", CLOCK, CLOCK_PERIOD, CLOCK))
        if not propagated:
            problems.append("clock %s is ideal, not propagated" % name)

    # separate min and max delays on every port
    if not ports:
        problems.append("no port delays listed")
    missing = [name for direction, name, low, high, shared in ports if "none" in (low, high)]
    shared = [name for direction, name, low, high, shared in ports
              if shared == "1" and "none" not in (low, high)]
    if missing:
        problems.append("%d ports lack a min or max delay (%s)" % (len(missing), " ".join(missing[:5])))
    if shared:
        problems.append("%d ports have one delay for min and max (%s)" % (len(shared), " ".join(shared[:5])))
    if "create_clock" not in commands:
        problems.append("the written SDC has no create_clock")
    for command in EXCEPTIONS:
        if command in commands:
            notes.append("%s has %d %s in its SDC, which must each have a reason" % (unit, commands[command], command))

    # unconstrained endpoints and the rest of check_setup
    if check_clean is None:
        problems.append("no check_setup result")
    elif not check_clean or findings:
        problems.append("check_setup: %s" % "; ".join(findings[:6] or ["not clean"]))

    if parasitics is None:
        problems.append("no parasitic annotation")
    elif parasitics != (0, 0):
        problems.append("%d drivers without parasitics and %d with part of them" % parasitics)

    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                problems.append("no %s slack at %s" % (check, corner))
    if nets is None or nets[0] == 0:
        problems.append("no net count")
    return slacks, nets, problems


def spef_connectivity(path):
    """Signal nets of two or more pins in the extracted parasitics, those whose resistor
    network joins every pin, and the names of a few that do not."""
    if not path.is_file():
        raise UnitError("%s is missing" % path)
    names, section = {}, None
    nets = connected = 0
    open_nets = []
    net, pins, parent = None, [], {}

    def root(node):
        while parent.get(node, node) != node:
            parent[node] = parent.get(parent[node], parent[node])
            node = parent[node]
        return node

    with path.open() as spef:
        for line in spef:
            fields = line.split()
            if not fields:
                continue
            head = fields[0]
            if head == "*NAME_MAP":
                section = "names"
            elif head == "*D_NET":
                net, pins, parent, section = fields[1], [], {}, "net"
            elif head in ("*CONN", "*CAP", "*RES"):
                section = head
            elif head == "*END":
                if net is None:
                    raise UnitError("%s has an *END outside a net" % path)
                if len(pins) >= 2:
                    nets += 1
                    if all(pin in parent for pin in pins) and len({root(pin) for pin in pins}) == 1:
                        connected += 1
                    elif len(open_nets) < 5:
                        open_nets.append(names.get(net, net))
                net, section = None, None
            elif section == "names" and head.startswith("*") and len(fields) == 2:
                names[head] = fields[1]
            elif section == "*CONN" and head in ("*I", "*P"):
                pins.append(fields[1])
            elif section == "*RES" and len(fields) >= 4:
                for node in fields[1:3]:
                    parent.setdefault(node, node)
                parent[root(fields[1])] = root(fields[2])
    if net is not None:
        raise UnitError("%s ends inside net %s" % (path, net))
    return nets, connected, open_nets


def unit_row(work, unit, layouts, notes):
    logs = work / unit / "logs/asap7" / unit / "base"
    reports = work / unit / "reports/asap7" / unit / "base"
    results = work / unit / "results/asap7" / unit / "base"
    cells, area, utilization = metrics(logs / "6_report.json", (
        "finish__design__instance__count__stdcell", "finish__design__instance__area",
        "finish__design__instance__utilization"))
    (drc,) = metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    listed = violations(reports / "5_route_drc.rpt")
    slacks, (nets, routed), problems = corners(reports / "6_corners.rpt", unit, notes)

    # the size laid out must be that of the row
    if unit in layouts:
        record = work / unit / "row"
        if not record.is_file():
            raise UnitError("%s is missing" % record)
        row_utilization, values = layouts[unit]
        expected = " ".join([unit, row_utilization] + values)
        if record.read_text().split() != expected.split():
            problems.append("was laid out as %r, but its row is now %r" % (record.read_text().strip(), expected))

    # A layout resumed from a later step can fail and leave the figures of the run
    # before, so every file must be written after the one it follows.
    order = [results / "1_synth.odb", reports / "5_route_drc.rpt", logs / "5_2_route.json",
             results / "6_final.spef", reports / "6_corners.rpt", logs / "6_report.json"]
    for path in order:
        if not path.is_file():
            raise UnitError("%s is missing" % path)
    for earlier, later in zip(order, order[1:]):
        if later.stat().st_mtime < earlier.stat().st_mtime:
            raise UnitError("%s is older than %s, so it is left from an earlier run" % (later, earlier))

    # A net with a wire can still miss a pin, so the extracted network must join them all.
    extracted, joined, open_nets = spef_connectivity(results / "6_final.spef")
    if extracted != nets:
        problems.append("%d nets of two or more pins in the design, %d in the parasitics" % (nets, extracted))
    if joined != extracted:
        problems.append("%d of %d extracted nets do not join all their pins (%s)"
                        % (extracted - joined, extracted, " ".join(open_nets)))
    routed = min(routed, joined)

    if listed != drc:
        notes.append("%s router report lists %d violations, its metrics %d" % (unit, listed, drc))
        drc = max(drc, listed)
    clean = drc == 0 and routed == nets and not problems
    row = [unit, str(cells), "%.0f" % area, "%.1f" % (100 * utilization)]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack, start, end = slacks.get((corner, check), (None, "", ""))
            row.append("-" if slack is None else "%.1f" % slack)
            if slack is not None and slack < 0:
                clean = False
                notes.append("%s %s %s %.4f ps from %s to %s" % (unit, corner, check, slack, start, end))
    for problem in problems:
        notes.append("%s %s" % (unit, problem))
    row += [str(nets), str(routed), str(drc), "clean" if clean else "fails"]
    return row, clean


def report(work, layouts):
    header = ["unit", "cells", "area um2", "util %"]
    header += ["%s %s ps" % (corner, check) for corner in CORNERS for check in ("setup", "hold")]
    header += ["nets", "routed", "DRC", "result"]
    table, notes, failed = [], [], False
    for unit in layouts:
        try:
            row, clean = unit_row(work, unit, layouts, notes)
        except UnitError as error:
            row, clean = [unit] + ["-"] * (len(header) - 2) + ["fails"], False
            notes.append("%s %s" % (unit, error))
        failed |= not clean
        table.append(row)

    widths = [max(len(row[index]) for row in table + [header]) for index in range(len(header))]
    for row in [header] + table:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for note in notes:
        print(note)
    return failed


def main():
    arguments = sys.argv[1:]
    if arguments[:1] == ["--rows"]:
        layouts, errors = check_rows(arguments[1:])
        for unit, (utilization, values) in layouts.items():
            print(" ".join([unit, utilization] + values))
        if errors:
            fail("%s does not lay out every unit of %s" % (UNITS, TOP))
        return
    if not arguments or arguments[0].startswith("-"):
        fail("usage: report.py work-folder [unit ...] or report.py --rows [unit ...]")
    work = Path(arguments[0])
    layouts, errors = check_rows(arguments[1:])
    failed = report(work, layouts)
    sys.exit(1 if failed or errors else 0)


if __name__ == "__main__":
    main()
