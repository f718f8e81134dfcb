#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv and run them against the unit tests."""

import argparse
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
EQUIVALENCE = "dv/mutants/eqy"
SEED = "scripts/mutants.seed"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "target"]
COPY = ["Makefile", "rtl", "dv", "scripts", "sw"]
DRAW = 30
MAX_WAIVERS = 2

# units in draw order, each with its own test target
UNITS = {
    "kb_bch": "test-bch",
    "kb_syn": "test-syn",
    "kb_wmem": "test-wmem",
    "kb_sched": "test-sched-mid",
    "kb_supd": "test-supd-reduced",
    "kb_txfrm": "test-tx",
    "kb_enc": "test-tx",
    "kb_rxsync": "test-rx",
    "kb_out": "test-rx",
    "kb_regs": "test-regs",
    "kb_stat": "test-regs",
}
SKIP_DIRS = ("rtl/tables/", "rtl/ram/", "rtl/top/")

KEYWORD = re.compile(
    r"(reg|wire|integer|genvar|localparam|parameter|input|output|inout|function|endfunction|"
    r"task|endtask|module|endmodule|generate|endgenerate|always|initial|for|case|casez|casex|"
    r"endcase|begin|end|else|default|assign|`\w+)\b"
)
DECLARATION = re.compile(r"(reg|wire|integer|genvar|localparam|parameter|input|output|inout)\b")
NET_ASSIGN = re.compile(r"wire\b[^=;]*?(\w+)\s*=(?!=)")
INSTANCE = re.compile(r"(\w+)\s+(#\s*\(|\w+\s*\()")
SINGLE_BIT = re.compile(r"^\s*(?:(?:input|output|inout)\s+)?(?:wire|reg)\s+(?:signed\s+)?(\w+)", re.M)
CONDITION = re.compile(r"(end\s+)?(else\s+)?if\s*\(")
COMPARE = re.compile(r"==|!=|<=|>=|&&|\|\||(?<!<)<(?![<=])|(?<![>-])>(?![>=])|!(?!=)")
CONTROL_NAME = re.compile(
    r"valid|ready|state|count|enable|busy|full|empty|ptr|pointer|credit|pending|flush|lock|done|"
    r"start|last|first|stop|alarm|timer|wait|hold|grant|request|ack|phase|level|epoch|gen|slot|"
    r"active|forming|oldest|leave|clear|dirty|flight|select|index|row|addr|head|tail|kill|found|"
    r"good|bad|limit|deficit|floor|weight|interval|snap|apply|strobe|irq|status|turn|rank|match|"
    r"bank|write|read|wr_|rd_|move|take|issue|accept|drop|keep|ok|hit|error|mapped",
    re.I,
)


def depth_map(code):
    """Bracket depth before each character."""
    depth, out = 0, []
    for char in code:
        if char in ")]}":
            depth -= 1
        out.append(depth)
        if char in "([{":
            depth += 1
    return out


def closing(code, start):
    """Index of the bracket closing the one at start, or None."""
    depth = 0
    for index in range(start, len(code)):
        if code[index] in "([{":
            depth += 1
        elif code[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return None


def assignment(code):
    """Position, length and kind of the assignment operator outside brackets."""
    depths = depth_map(code)
    for index, char in enumerate(code):
        if depths[index] or char not in "<=":
            continue
        if char == "<" and code[index + 1 : index + 2] == "=" and code[index - 1 : index] != "<":
            return index, 2, "nonblocking"
        if char == "=" and code[index - 1 : index] not in "=!<>" and code[index + 1 : index + 2] != "=":
            return index, 1, "blocking"
    return None


def top_colon(code):
    depths = depth_map(code)
    for index, char in enumerate(code):
        if char in "=?":
            return None
        if char == ":" and not depths[index]:
            return index
    return None


def scan(path):
    """Logic statements of one file as (kind, lhs, [(line, text, code, span)]), and its 1-bit names."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    single_bits = set(SINGLE_BIT.findall("\n".join(lines)))
    statements, current, skip, comment, case_depth = [], None, False, False, 0
    procedural, depth, generate = False, 0, False
    for number, text in enumerate(lines, 1):
        code = text
        if comment:
            if "*/" not in code:
                continue
            code, comment = " " * (code.index("*/") + 2) + code[code.index("*/") + 2 :], False
        code = re.sub(r"/\*.*?\*/", lambda match: " " * len(match.group()), code)
        if "/*" in code:
            code, comment = code[: code.index("/*")], True
        code = code.split("//")[0].rstrip()
        stripped = code.strip()
        if not stripped:
            continue
        word = stripped.split()[0].rstrip("(;:")
        if procedural:
            depth += len(re.findall(r"\bbegin\b", stripped)) - len(re.findall(r"\bend\b", stripped))
            procedural = depth > 0 and word not in ("endfunction", "endtask")
        elif word in ("always", "initial", "function", "task"):
            procedural, depth = True, 1
        elif word in ("generate", "endgenerate"):
            generate = word == "generate"
        if skip:
            skip = not stripped.endswith(";")
            continue
        if current is not None:
            current[2].append((number, text, code, len(code) - len(code.lstrip())))
            if stripped.endswith(";") or stripped.endswith("begin"):
                current = None
            continue
        if word == "module" or (INSTANCE.match(stripped) and not KEYWORD.match(word)):
            skip = not stripped.endswith(";")
            continue
        if word in ("case", "casez", "casex") or stripped.startswith("unique case"):
            case_depth += 1
            continue
        if word == "endcase":
            case_depth -= 1
            continue
        match = CONDITION.match(stripped)
        if match:
            if generate and not procedural:
                continue
            indent = len(code) - len(code.lstrip())
            open_paren = indent + match.end() - 1
            close = closing(code, open_paren)
            if close is not None and code[open_paren + 1 : close].strip() == "!rst_n":
                continue
            statement = ("if", "", [(number, text, code, open_paren)])
            statements.append(statement)
            if close is None:
                current = statement
            continue
        match = NET_ASSIGN.match(stripped)
        if match and match.group(1).startswith("unused"):
            skip = not stripped.endswith(";")
            continue
        if match:
            found = assignment(code)
            statement = ("net", match.group(1), [(number, text, code, found[0] + found[1])])
        elif DECLARATION.match(stripped):
            skip = not stripped.endswith(";")
            continue
        elif KEYWORD.match(stripped) and word not in ("assign", "default"):
            continue
        else:
            colon = top_colon(code) if case_depth else None
            body = code[colon + 1 :] if colon is not None else code
            offset = colon + 1 if colon is not None else 0
            found = assignment(body)
            if found is None and colon is None:
                continue
            span = offset + (found[0] + found[1] if found else 0)
            target = re.sub(r"^\s*assign\s+", "", body[: found[0]]) if found else ""
            kind = "case" if colon is not None else (found[2] if found else "other")
            statement = (kind, target.strip(), [(number, text, code, span)])
        statements.append(statement)
        if not stripped.endswith(";"):
            current = statement
    return statements, single_bits


def outside_brackets(expression):
    return re.sub(r"\[[^\[\]]*\]", "", expression)


def base_name(lhs):
    return re.sub(r"_(reg|next)$", "", re.match(r"\w*", lhs).group())


def arithmetic(expression):
    return re.search(r"(?<![+-])[+-](?![+:-])", outside_brackets(expression))


def classify(kind, lhs, expression, single_bits, counters):
    """Control for conditions, comparisons, counters, flags and named control state."""
    name = re.match(r"\w*", lhs).group()
    if kind in ("if", "case") or COMPARE.search(expression):
        return "control"
    if "^" in expression:
        return "data"
    if arithmetic(expression) or base_name(lhs) in counters or name in single_bits:
        return "control"
    return "control" if CONTROL_NAME.search(name) else "data"


def inside_index(code, position):
    depth = 0
    for char in code[:position]:
        depth += char == "["
        depth -= char == "]"
    return depth > 0


def replication(code, position):
    """True inside the count of a replication such as {(W - 1) {1'b0}}."""
    depth = 0
    for index in range(position - 1, -1, -1):
        depth += (code[index] in ")]}") - (code[index] in "([{")
        if depth < 0:
            close = closing(code, index)
            if code[index] == "(" and close is not None and code[close + 1 :].lstrip().startswith("{"):
                return True
            depth = 0
    return False


# fault operators
def negate_condition(code, span, kind):
    if kind != "if" or code[span : span + 1] != "(":
        return None
    close = closing(code, span)
    if close is None:
        return None
    condition = code[span + 1 : close].strip()
    simple = re.fullmatch(r"!\s*(\w+(\[[^\]]*\])?)", condition)
    negated = simple.group(1) if simple else "!(" + condition + ")"
    return code[: span + 1] + negated + code[close:]


def swap_conditional(code, span, kind):
    question = code.find("?", span)
    if question < 0:
        return None
    depth, colon, end = 0, None, len(code)
    for index in range(question + 1, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                end = index
                break
        elif char == "?" and not depth and colon is not None:
            continue
        elif char == ":" and not depth and colon is None:
            colon = index
        elif char in ",;" and not depth:
            end = index
            break
    if colon is None:
        return None
    first, second = code[question + 1 : colon].strip(), code[colon + 1 : end].strip()
    if not second:
        return None
    return code[:question] + "? " + second + " : " + first + code[end:]


OPERAND = re.compile(r"\s*[~!-]?\s*(\d*'[sS]?[bdhBDH][0-9a-fA-F_xzXZ]+|`?\w+(\s*\([^()]*\))?(\s*\[[^\[\]]*\])*)")


def first_operand(code, span, kind):
    if kind != "nonblocking" or not code.rstrip().endswith(";"):
        return None
    right = code[span:].rstrip()[:-1]
    match = OPERAND.match(right)
    if not match or not right[match.end() :].strip():
        return None
    return code[:span] + " " + match.group().strip() + ";"


def bit_index(code, span, kind):
    match = re.compile(r"(?<=[\w\]])\[([^\[\]:]+)\]").search(code, span)
    if not match:
        return None
    index = match.group(1).strip()
    new = str(int(index) + 1) if index.isdigit() else index + " + 1"
    return code[: match.start(1)] + new + code[match.end(1) :]


def plus_minus(sign, other):
    pattern = re.compile(r"\%s(\s*)((\d+)?'[sS]?[dDbBhH]0*1|1)(?![\w'])" % sign)

    def operator(code, span, kind):
        for match in pattern.finditer(code, span):
            position = match.start()
            if inside_index(code, position) or replication(code, position) or code[position - 1] in "+-":
                continue
            if not code[match.end() :].lstrip().startswith("{"):
                return code[: match.start()] + other + code[match.start() + 1 :]
        return None

    return operator


def swap(pattern, new):
    compiled = re.compile(pattern)

    def operator(code, span, kind):
        match = compiled.search(code, span)
        if not match:
            return None
        return code[: match.start()] + new + code[match.end() :]

    return operator


def flip_constant(code, span, kind):
    match = re.compile(r"(?<![\w'])1'b([01])(?!\w)").search(code, span)
    if not match:
        return None
    return code[: match.start(1)] + ("0" if match.group(1) == "1" else "1") + code[match.end(1) :]


# tried in this order, the first that changes the line wins
OPERATORS = [
    negate_condition,
    swap(r"(?<![=!<>])==(?!=)", "!="),
    swap(r"!=(?!=)", "=="),
    swap(r"(?<![<])<(?![<=])", "<="),
    swap(r"(?<![<])<=", "<"),
    swap(r"(?<![>-])>(?![>=])", ">="),
    swap(r"(?<![>])>=", ">"),
    swap(r"&&", "||"),
    swap(r"\|\|", "&&"),
    plus_minus("+", "-"),
    plus_minus("-", "+"),
    swap(r"\^", "|"),
    swap(r"(?<!&)&(?!&)", "|"),
    swap(r"(?<!\|)\|(?!\|)", "&"),
    flip_constant,
    bit_index,
    swap_conditional,
    first_operand,
]


def mutate(code, span, kind):
    for operator in OPERATORS:
        new = operator(code, span, kind)
        if new is not None and new.strip() != code.strip():
            return new
    return None


def unit_files():
    owner, missing = {}, []
    for unit in UNITS:
        lists = sorted(glob.glob(os.path.join(ROOT, "rtl", "*", unit + ".f")))
        if not lists:
            missing.append(unit)
            continue
        with open(lists[0]) as handle:
            for entry in handle.read().split("\n"):
                path = entry.split("//")[0].strip()
                if not path.endswith((".v", ".sv")) or path[0] in "+-" or path.endswith("_chk.sv"):
                    continue
                if not path.startswith(SKIP_DIRS):
                    owner.setdefault(path, unit)
    return owner, missing


def candidates():
    owner, missing = unit_files()
    pool = []
    for path, unit in owner.items():
        statements, single_bits = scan(path)
        expressions = [" ".join(code[span:] for _, _, code, span in lines) for _, _, lines in statements]
        counters = set()
        for (kind, lhs, lines), expression in zip(statements, expressions):
            if lhs and (COMPARE.search(expression) or arithmetic(expression)):
                counters.add(base_name(lhs))
        for (kind, lhs, lines), expression in zip(statements, expressions):
            group = classify(kind, lhs, expression, single_bits, counters)
            for position, (number, text, code, span) in enumerate(lines):
                line_kind = kind if position == 0 else "continued"
                new = mutate(code, span, line_kind)
                if new is None or "\t" in text:
                    continue
                comment = text[len(code) :]
                pool.append([unit, path, str(number), group, text.strip(), (new + comment).strip()])
    return pool, missing


def read_table(path):
    with open(path) as handle:
        lines = [line.split("\t") for line in handle.read().split("\n") if line.strip()]
    return [dict(zip(lines[0], row)) for row in lines[1:]]


def shuffle(lines, count):
    if count <= 0 or not lines:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(lines) + "\n")
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), "--random-source=" + os.path.join(ROOT, SEED), handle.name],
            check=True,
            capture_output=True,
            text=True,
        )
    finally:
        os.unlink(handle.name)
    return result.stdout.split("\n")[:count]


def draw(arguments):
    table = os.path.join(ROOT, TABLE)
    if os.path.exists(table) and not arguments.add and not arguments.list:
        sys.exit("draw: %s exists, later draws only add rows (draw --add N)" % TABLE)
    if arguments.add and not os.path.exists(table):
        sys.exit("draw: --add needs an existing %s" % TABLE)
    pool, missing = candidates()
    if arguments.units:
        pool = [row for row in pool if row[0] in arguments.units.split(",")]
    for unit in missing:
        print("draw: no file list for %s, its lines are not drawn" % unit, file=sys.stderr)
    if arguments.list:
        for row in pool:
            print("\t".join(row))
        counts = {group: sum(row[3] == group for row in pool) for group in ("control", "data")}
        print("candidates: %(control)d control, %(data)d data" % counts, file=sys.stderr)
        return 0
    rows = read_table(table) if arguments.add else []
    taken = {(row["file"], row["line"]) for row in rows}
    count = arguments.add or DRAW
    picked = []
    for group, share in (("control", (count + 1) // 2), ("data", count // 2)):
        keys = ["%s:%s" % (row[1], row[2]) for row in pool if row[3] == group and (row[1], row[2]) not in taken]
        chosen = set(shuffle(keys, share))
        if len(chosen) < share:
            sys.exit("draw: only %d %s lines left, %d asked for" % (len(chosen), group, share))
        picked += [row for row in pool if row[3] == group and "%s:%s" % (row[1], row[2]) in chosen]
    first = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    mode = "a" if arguments.add else "w"
    with open(table, mode) as handle:
        if not arguments.add:
            handle.write("\t".join(COLUMNS) + "\n")
        for number, row in enumerate(picked, first):
            handle.write("\t".join(["m%02d" % number] + row + [UNITS[row[0]]]) + "\n")
    print("draw: %d rows written to %s" % (len(picked), TABLE))
    return 0


# relative cost of the test targets of the mutants, measured in cpu seconds of a plain build and run
TARGET_COSTS = {"test-supd-proof-stale": 10, "test-wmem-proof": 2, "test-rx-out": 2}

# what a testbench prints once it runs: summaries, checks, assertions, the cycle watchdog
TEST_OUTPUT = re.compile(r"\d+ passed, \d+ failed|\b(PASS|FAIL)\b|Assertion failed|[Ww]atchdog|\$stop|\$fatal")
MAKE_FAILURE = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[(?:[^\]]*?: )?([^\]:]+)\] (.*)$", re.M)


def outcome(log, code):
    """Killed only when the test recipe itself failed after the testbench started."""
    if code == 0:
        return "survived"
    failures = MAKE_FAILURE.findall(log)
    target, message = failures[-1] if failures else ("", "")
    crashed = re.search(r"Segmentation fault|Aborted|core dumped", message)
    if target.strip().startswith("test-") and (TEST_OUTPUT.search(log) or crashed):
        return "killed"
    return "no-build"


def words(text):
    return " ".join(text.split())


def run_logged(command, cwd, log_path, timeout, environment=None):
    """Runs a command with its output in a log; returns its exit code and log text, or None on a time-out."""
    with open(log_path, "w+") as log:
        process = subprocess.Popen(command, cwd=cwd, env=environment, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, ""
        log.seek(0)
        return code, log.read()


def has_proof(row):
    return os.path.exists(os.path.join(ROOT, EQUIVALENCE, row["id"] + ".eqy"))


def run_one(row, build, timeout, jobs=1, environment=None):
    folder = os.path.join(build, "mutants", row["id"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    source_path = os.path.join(ROOT, row["file"])
    lines = open(source_path).read().split("\n") if os.path.exists(source_path) else []
    number = int(row["line"])
    if number > len(lines) or words(lines[number - 1]) != words(row["old"]):
        moved = [str(index) for index, text in enumerate(lines, 1) if words(text) == words(row["old"])]
        return "line gone" + (" (old text at line %s)" % ",".join(moved) if moved else ""), 0

    # a row with an equivalence proof cannot be killed by any test, so only the proof runs;
    # prove.sh makes copies of its own
    if has_proof(row):
        start = time.time()
        return prove(row, folder, timeout), time.time() - start

    for name in COPY:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name), ignore=shutil.ignore_patterns("__pycache__"))
        elif os.path.exists(source):
            shutil.copy2(source, folder)
    path = os.path.join(folder, row["file"])
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    start = time.time()
    # a fresh make, so a caller's jobserver and level do not leak into the copy
    command = ["make", "-s", "-j%d" % jobs, row["target"], "BUILD=" + os.path.join(folder, "build"),
               "VERILATOR_JOBS=%d" % jobs, "VERILATOR_GROUPS=0"]
    if environment is None:
        environment = {key: value for key, value in os.environ.items()
                       if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    # every copy compiles through one object cache, so the files that its line leaves
    # alone are taken from the copies before it
    environment = dict(environment)
    environment.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
    code, log = run_logged(command, folder, os.path.join(folder, "run.log"), timeout, environment)
    # only the log is kept: the models of forty copies would fill several gigabytes
    for name in os.listdir(folder):
        if name != "run.log":
            path = os.path.join(folder, name)
            shutil.rmtree(path) if os.path.isdir(path) else os.remove(path)
    if code is None:
        return "timeout", time.time() - start
    return outcome(log, code), time.time() - start


def prove(row, folder, timeout):
    # a survivor with an equivalence proof counts only when eqy proves it again
    command = ["bash", os.path.join(EQUIVALENCE, "prove.sh"), row["id"]]
    environment = dict(os.environ, BUILD=os.path.join(folder, "eqy"))
    code, _ = run_logged(command, ROOT, os.path.join(folder, "eqy.log"), timeout, environment)
    if code is None:
        return "survived (equivalence proof timed out)"
    return "equivalent" if code == 0 else "survived (equivalence proof failed)"


def select(units, ids):
    """Rows of the table to run and the waivers, checked."""
    table = os.path.join(ROOT, TABLE)
    if not os.path.exists(table):
        sys.exit("run: no table %s" % TABLE)
    rows = read_table(table)
    with open(table) as handle:
        if handle.readline().rstrip("\n").split("\t") != COLUMNS:
            sys.exit("run: %s does not have the columns %s" % (TABLE, " ".join(COLUMNS)))
    waivers = {}
    if os.path.exists(os.path.join(ROOT, WAIVERS)):
        for row in read_table(os.path.join(ROOT, WAIVERS)):
            waivers[row["id"]] = row.get("reason", "")
    if len(waivers) > MAX_WAIVERS:
        sys.exit("run: %d waivers, at most %d are allowed" % (len(waivers), MAX_WAIVERS))
    if units:
        units = units.split(",")
        unknown = [unit for unit in units if unit not in UNITS]
        if unknown:
            sys.exit("run: unknown unit %s" % ",".join(unknown))
        rows = [row for row in rows if row["unit"] in units]
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if not rows:
        sys.exit("run: no mutants selected")
    return rows, waivers


def report(rows, results, waivers):
    tally, failing = {}, 0
    for row, (result, seconds) in zip(rows, results):
        status, _, note = result.partition(" (")
        waived = status in ("survived", "timeout") and row["id"] in waivers
        # a row whose line is gone or that does not build must leave the table, so it fails the run too
        failing += status in ("survived", "timeout", "line gone", "no-build") and not waived
        tally[status] = tally.get(status, 0) + 1
        note = "waived: " + waivers[row["id"]] if waived else note.rstrip(")")
        print("%-4s %-9s %-9s %s:%s (%ds) %s" % (row["id"], row["unit"], status, row["file"], row["line"], seconds, note))
    print("mutants: " + ", ".join("%d %s" % (tally[key], key) for key in sorted(tally)))
    return 1 if failing else 0


def run(arguments):
    rows, waivers = select(arguments.units, arguments.ids)
    build = os.path.abspath(os.path.join(ROOT, os.environ.get("BUILD", "build")))
    # the slowest tests start first, so the pool does not end on one long build
    order = sorted(rows, key=lambda row: -TARGET_COSTS.get(row["target"], 1))
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        done = dict(zip([row["id"] for row in order], pool.map(lambda row: run_one(row, build, arguments.timeout), order)))
    return report(rows, [done[row["id"]] for row in rows], waivers)


def main():
    os.chdir(ROOT)
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw the lines and write the table")
    draw_parser.add_argument("--add", type=int, default=0, metavar="N", help="append N rows to the table")
    draw_parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    draw_parser.add_argument("--units", help="comma-separated units whose lines are drawn, all when not given")
    run_parser = commands.add_parser("run", help="run mutants against their test targets")
    run_parser.add_argument("ids", nargs="*", help="mutant ids, all rows when none are given")
    run_parser.add_argument("--units", help="comma-separated units whose rows run")
    run_parser.add_argument("--timeout", type=int, default=2400, help="wall-clock limit per mutant in seconds")
    run_parser.add_argument("--jobs", type=int, default=1, help="mutants run in parallel")
    arguments = parser.parse_args()
    return draw(arguments) if arguments.command == "draw" else run(arguments)


if __name__ == "__main__":
    sys.exit(main())
