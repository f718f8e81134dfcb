#!/usr/bin/env python3
"""Merge the coverage data of a test run and check it against the thresholds and cover points."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_POINTS = "dv/coverage/cover_points.txt"
INSTRUMENT = "dv/coverage/coverage.vlt"
LINE_THRESHOLD = 90.0
BRANCH_THRESHOLD = 90.0
TOP_LIST = "rtl/top/kb_top.f"
SHARED = "shared"


def relative(path):
    return os.path.relpath(os.path.join(ROOT, path), ROOT)


def shipped_units():
    """Unit of every shipped RTL file, from the file lists; files in several lists are shared."""
    owners = {}
    for filelist in sorted(glob.glob(os.path.join(ROOT, "rtl/*/*.f"))):
        unit = os.path.splitext(os.path.basename(filelist))[0]
        with open(filelist) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith(("+", "-", "//")) and line.endswith((".v", ".sv")):
                    owners.setdefault(relative(line), set()).add(unit)
    units = {}
    for path, names in owners.items():
        if len(names) > 1:
            names = names - {"kb_top"}
        units[path] = names.pop() if len(names) == 1 else SHARED
    return units


def function_lines(path, name):
    """First and last line of function name in path, or None."""
    first = None
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            if first is None and re.match(r"\s*function\b.*\b%s\s*;" % re.escape(name), text):
                first = number
            elif first is not None and re.match(r"\s*endfunction\b", text):
                return first, number
    return None


def read_exclusions():
    """(path, first, last, reason) rows; a whole file has first = last = None."""
    rows, errors = [], []
    with open(os.path.join(ROOT, EXCLUSIONS)) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            match = re.fullmatch(r"([^:@]+)(?:@(\w+)|:(\d+)(?:-(\d+))?)?", fields[0])
            if not match or len(fields) < 2:
                errors.append("%s:%d: needs a file, optional lines or function and a reason" % (EXCLUSIONS, number))
                continue
            path, function, first, last = match.groups()
            path = relative(path)
            if function:
                span = function_lines(path, function) if os.path.isfile(os.path.join(ROOT, path)) else None
                if span is None:
                    errors.append("%s:%d: no function %s in %s" % (EXCLUSIONS, number, function, path))
                    continue
                first, last = span
            else:
                first = int(first) if first else None
                last = int(last) if last else first
            rows.append((path, first, last, fields[1]))
    return rows, errors


def excluded(rows, path, line):
    for row_path, first, last, _ in rows:
        if row_path == path and (first is None or first <= line <= last):
            return True
    return False


def read_lines(path):
    """Per source file, {line: count} from the DA records of an lcov file."""
    lines, current = {}, None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                current = lines.setdefault(relative(text[3:]), {})
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                current[int(number)] = max(current.get(int(number), 0), int(count))
    return lines


def read_points(path):
    """Fields and count of every point in a merged data file."""
    points = []
    entry = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = entry.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["f"] = relative(fields.get("f", ""))
            points.append((fields, int(match.group(2))))
    return points


def read_branches(points):
    """Per source file, {(line, column, arm): count} of the branch points, summed over instances."""
    branches = {}
    for fields, count in points:
        if fields.get("page", "").startswith("v_branch/"):
            arms = branches.setdefault(fields["f"], {})
            key = (int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            arms[key] = arms.get(key, 0) + count
    return branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the per-model coverage files")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    arguments = parser.parse_args()

    failures = []
    data = sorted(glob.glob(os.path.join(arguments.data, "*.dat")))
    if not data:
        print("coverage: no data in %s, run the tests with COVERAGE=1 first" % arguments.data)
        return 1
    os.makedirs(arguments.out, exist_ok=True)
    merged = os.path.join(arguments.out, "merged.dat")
    info = os.path.join(arguments.out, "merged.info")
    tool = arguments.verilator_coverage
    subprocess.run([tool, "--write", merged] + data, check=True)
    subprocess.run([tool, "--write-info", info, merged], check=True)
    print("coverage: %d data files merged into %s" % (len(data), merged))

    units = shipped_units()
    rows, errors = read_exclusions()
    failures += errors
    lines = read_lines(info)
    points = read_points(merged)
    branches = read_branches(points)

    # files left uninstrumented must be excluded whole
    with open(os.path.join(ROOT, INSTRUMENT)) as handle:
        patterns = re.findall(r'^coverage_off\s+-file\s+"([^"]+)"', handle.read(), re.M)
    for path in sorted(units):
        whole = any(row[0] == path and row[1] is None for row in rows)
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns) and not whole:
            failures.append("%s: not instrumented by %s but not excluded in %s" % (path, INSTRUMENT, EXCLUSIONS))

    # pragmas would drop points without a listed reason
    for path in sorted(units):
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if "coverage_off" in text:
                    failures.append("%s:%d: coverage pragma in shipped RTL, list the lines in %s instead"
                                    % (path, number, EXCLUSIONS))

    # counts per unit
    totals = {}
    used = set()
    for path, unit in sorted(units.items()):
        whole = any(row[0] == path and row[1] is None for row in rows)
        if whole:
            used.add(path)
            continue
        if path not in lines:
            failures.append("%s: no coverage data (not built by any test that ran)" % path)
            continue
        counts = totals.setdefault(unit, [0, 0, 0, 0])
        for number, count in lines[path].items():
            if excluded(rows, path, number):
                used.add((path, number))
                continue
            counts[0] += count > 0
            counts[1] += 1
        for (number, _, _), count in branches.get(path, {}).items():
            if excluded(rows, path, number):
                used.add((path, number))
                continue
            counts[2] += count > 0
            counts[3] += 1

    for path, first, last, _ in rows:
        if first is None and path not in units:
            failures.append("%s: excluded file is not shipped RTL" % path)
        elif first is not None and not any((path, n) in used for n in range(first, last + 1)):
            print("coverage: note, exclusion %s:%d-%d matches no point of this run" % (path, first, last))

    print("")
    print("%-12s %8s %16s %8s %16s" % ("unit", "lines", "", "branches", ""))
    grand = [0, 0, 0, 0]
    for unit in sorted(totals):
        counts = totals[unit]
        grand = [a + b for a, b in zip(grand, counts)]
        print("%-12s %7.1f%% %7d of %6d %7.1f%% %7d of %6d"
              % (unit, percent(counts[0], counts[1]), counts[0], counts[1],
                 percent(counts[2], counts[3]), counts[2], counts[3]))
    line_total = percent(grand[0], grand[1])
    branch_total = percent(grand[2], grand[3])
    print("%-12s %7.1f%% %7d of %6d %7.1f%% %7d of %6d"
          % ("total", line_total, grand[0], grand[1], branch_total, grand[2], grand[3]))
    print("excluded: %d whole files and %d line ranges, listed in %s"
          % (sum(row[1] is None for row in rows), sum(row[1] is not None for row in rows), EXCLUSIONS))
    if line_total < LINE_THRESHOLD:
        failures.append("line coverage %.1f%% is below %.0f%%" % (line_total, LINE_THRESHOLD))
    if branch_total < BRANCH_THRESHOLD:
        failures.append("branch coverage %.1f%% is below %.0f%%" % (branch_total, BRANCH_THRESHOLD))

    # cover points of the test plan
    print("")
    with open(os.path.join(ROOT, COVER_POINTS)) as handle:
        wanted = [text.split() for text in handle if text.strip() and not text.startswith("#")]
    for name, checker in wanted:
        counts = [count for fields, count in points
                  if fields.get("page", "").startswith("v_user/") and fields.get("o") == name
                  and os.path.basename(fields["f"]) == checker + ".sv"]
        if not counts:
            status = "MISSING"
            failures.append("cover point %s of %s is missing" % (name, checker))
        elif sum(counts) == 0:
            status = "NOT HIT"
            failures.append("cover point %s of %s is not hit" % (name, checker))
        else:
            status = "hit %d" % sum(counts)
        print("%-22s %-14s %s" % (name, checker, status))

    print("")
    for failure in failures:
        print("FAIL  " + failure)
    print("coverage %s: lines %.1f%%, branches %.1f%%, thresholds %.0f%% and %.0f%%"
          % ("failed" if failures else "passed", line_total, branch_total, LINE_THRESHOLD, BRANCH_THRESHOLD))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
