#!/usr/bin/env python3
"""Layout figures of each unit from the flow's reports: cells, area, utilization, worst setup
and hold slack at each corner, routed nets and router DRC count. A missing report, field or
unparsed line fails, and so does a unit that is not clean."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"^corner (\S+) (setup|hold) (-?[0-9.]+) from (\S+) to (\S+)$")
NETS = re.compile(r"^nets (\d+) routed (\d+)$")
NONE = re.compile(r"^corner (\S+) (setup|hold) none$")
CHECKS = [(corner, check) for corner in CORNERS for check in ("setup", "hold")]


def fail(message):
    sys.exit("pnr report: " + message)


def metrics(path, keys):
    if not path.is_file():
        fail("%s is missing" % path)
    try:
        data = json.loads(path.read_text())
    except ValueError as error:
        fail("%s does not parse: %s" % (path, error))
    values = []
    for key in keys:
        if key not in data:
            fail("%s has no %s" % (path, key))
        if isinstance(data[key], bool) or not isinstance(data[key], (int, float)):
            fail("%s gives %s as %r, not a number" % (path, key, data[key]))
        values.append(data[key])
    return values


def violations(path):
    if not path.is_file():
        fail("%s is missing" % path)
    return sum(1 for line in path.read_text().splitlines() if line.strip().startswith("violation type:"))


def corners(path):
    if not path.is_file():
        fail("%s is missing" % path)
    slacks, nets = {}, None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        slack = SLACK.match(line)
        count = NETS.match(line)
        empty = NONE.match(line)
        if slack:
            key = (slack.group(1), slack.group(2))
            if key not in CHECKS or key in slacks:
                fail("line %d of %s repeats or names no corner of the flow: %r" % (number, path, line))
            try:
                slacks[key] = (float(slack.group(3)), slack.group(4), slack.group(5))
            except ValueError:
                fail("line %d of %s does not parse: %r" % (number, path, line))
        elif count and nets is None:
            nets = (int(count.group(1)), int(count.group(2)))
        elif empty:
            fail("%s has no constrained %s path at %s" % (path, empty.group(2), empty.group(1)))
        else:
            fail("line %d of %s does not parse: %r" % (number, path, line))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                fail("%s has no %s slack at %s" % (path, check, corner))
    if nets is None or nets[0] == 0:
        fail("%s has no net count" % path)
    return slacks, nets


def main():
    if len(sys.argv) < 3:
        fail("usage: report.py work-folder unit ...")
    work = Path(sys.argv[1])
    header = ["unit", "cells", "area um2", "util %"]
    header += ["%s %s ps" % (corner, check) for corner in CORNERS for check in ("setup", "hold")]
    header += ["nets", "routed", "DRC", "result"]
    rows, notes, failed = [], [], False
    for unit in sys.argv[2:]:
        logs = work / unit / "logs/asap7" / unit / "base"
        reports = work / unit / "reports/asap7" / unit / "base"
        cells, area, utilization = metrics(logs / "6_report.json", (
            "finish__design__instance__count__stdcell", "finish__design__instance__area",
            "finish__design__instance__utilization"))
        (drc,) = metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
        listed = violations(reports / "5_route_drc.rpt")
        slacks, (nets, routed) = corners(reports / "6_corners.rpt")

        # A layout resumed from a later step can fail and leave the figures of the run
        # before, so every file must be written after the one it follows.
        order = [work / unit / "results/asap7" / unit / "base/1_synth.odb",
                 reports / "5_route_drc.rpt", logs / "5_2_route.json",
                 reports / "6_corners.rpt", logs / "6_report.json"]
        for earlier, later in zip(order, order[1:]):
            if not earlier.is_file():
                fail("%s is missing" % earlier)
            if later.stat().st_mtime < earlier.stat().st_mtime:
                fail("%s is older than %s, so it is left from an earlier run" % (later, earlier))
        if listed != drc:
            notes.append("%s router report lists %d violations, its metrics %d" % (unit, listed, drc))
            drc = max(drc, listed)
        clean = drc == 0 and routed == nets
        row = [unit, str(cells), "%.0f" % area, "%.1f" % (100 * utilization)]
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack, start, end = slacks[(corner, check)]
                row.append("%.1f" % slack)
                if slack < 0:
                    clean = False
                    notes.append("%s %s %s %.1f ps from %s to %s" % (unit, corner, check, slack, start, end))
        row += [str(nets), str(routed), str(drc), "clean" if clean else "fails"]
        failed |= not clean
        rows.append(row)

    widths = [max(len(row[index]) for row in rows + [header]) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for note in notes:
        print(note)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
