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


def fail(message):
    sys.exit("pnr report: " + message)


def metrics(path, keys):
    if not path.is_file():
        fail("%s is missing" % path)
    data = json.loads(path.read_text())
    for key in keys:
        if key not in data:
            fail("%s has no %s" % (path, key))
    return [data[key] for key in keys]


def corners(path):
    if not path.is_file():
        fail("%s is missing" % path)
    slacks, nets = {}, None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        slack = SLACK.match(line)
        count = NETS.match(line)
        if slack:
            slacks[(slack.group(1), slack.group(2))] = (float(slack.group(3)), slack.group(4), slack.group(5))
        elif count:
            nets = (int(count.group(1)), int(count.group(2)))
        else:
            fail("line %d of %s does not parse: %r" % (number, path, line))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                fail("%s has no %s slack at %s" % (path, check, corner))
    if nets is None:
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
        if not (reports / "5_route_drc.rpt").is_file():
            fail("%s is missing" % (reports / "5_route_drc.rpt"))
        slacks, (nets, routed) = corners(reports / "6_corners.rpt")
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
