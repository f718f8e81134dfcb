#!/usr/bin/env python3
"""Run lint and elab, the test targets, the mutants and the proofs as one pool of jobs, longest first."""

import argparse
import fnmatch
import os
import queue
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

ROOT = mutants.ROOT
KNOWN = "dv/known_failures.txt"
GB = 1 << 30

# cpu seconds and peak memory in GB per compile job, as measured where a measurement was
# made and estimated elsewhere; they only order the pool and bound its memory, and the
# first pattern that matches a job wins
COSTS = [
    ("build */top/Vkb_top", 1700, 0.8),
    ("build */supd/*", 700, 1.0),
    ("build */sched/full/*", 400, 1.0),
    ("build *", 150, 0.8),
    ("test-top-*", 160, 0.3),
    ("test-supd", 300, 0.3),
    ("test-sched", 200, 0.3),
    ("test-*", 60, 0.3),
    ("mutant test-supd*", 250, 1.0),
    ("mutant *", 20, 0.8),
    ("formal-sched", 150, 1.0),
    ("formal-*", 70, 1.0),
    ("elab-kb_top", 400, 3.0),
    ("elab-kb_s*", 90, 1.0),
    ("elab-*", 15, 0.3),
    ("lint-*", 10, 0.3),
]
DEFAULT_COST = (30, 0.5)


class Job:
    def __init__(self, name, run, after=(), width=1, build=False):
        self.name = name
        self.run = run
        self.after = list(after)
        # jobs that must end first, whatever their result
        self.waits = []
        self.width = width
        self.build = build
        self.cost, memory = next(((cost, memory) for pattern, cost, memory in COSTS
                                  if fnmatch.fnmatchcase(name, pattern)), DEFAULT_COST)
        self.memory = memory * width * GB
        self.rank = 0
        self.result = None
        self.seconds = 0


def fresh_environment(extra=None):
    # every job is a make of its own, so a caller's jobserver does not limit it
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment.update(extra or {})
    return environment


def command_job(command, log, environment, timeout):
    def run():
        os.makedirs(os.path.dirname(log), exist_ok=True)
        code, _ = mutants.run_logged(command, ROOT, log, timeout, environment)
        if code is None:
            return "timeout"
        return "pass" if code == 0 else "fail"
    return run


def make_database(environment):
    """Prerequisites of every explicit target, as make expands them."""
    result = subprocess.run(["make", "-pq", "--no-print-directory", "list-tests"], cwd=ROOT,
                            env=environment, capture_output=True, text=True)
    rules = {}
    for line in result.stdout.split("\n"):
        match = re.match(r"^([^#\s%][^:=%]*?)::?(?!=)\s*(.*)$", line)
        if match and not line.startswith((".", "\t")):
            prerequisites = match.group(2).split("|")[0].split()
            rules.setdefault(match.group(1).strip(), []).extend(prerequisites)
    return rules


def binaries(target, rules, build, seen=None):
    """Files under the build folder that a test target needs, through its phony sub-targets."""
    seen = set() if seen is None else seen
    found = []
    for prerequisite in rules.get(target, []):
        if prerequisite in seen:
            continue
        seen.add(prerequisite)
        if prerequisite.startswith(build + "/"):
            found.append(prerequisite)
        elif prerequisite.startswith("test-"):
            found += binaries(prerequisite, rules, build, seen)
    return found


def make_list(target, environment):
    result = subprocess.run(["make", "-s", "--no-print-directory", target], cwd=ROOT, env=environment,
                            capture_output=True, text=True)
    if result.returncode:
        sys.exit("pool: make %s failed\n%s" % (target, result.stderr))
    return result.stdout.split()


def test_jobs(arguments, environment, logs):
    build = os.environ.get("BUILD", "build")
    # TEST_TARGETS picks a subset
    targets = os.environ.get("TEST_TARGETS", "").split() or make_list("list-tests", environment)
    rules = make_database(environment)
    jobs, builds = [], {}
    top_jobs = str(min(arguments.top_jobs, arguments.jobs))
    for target in targets:
        needed = binaries(target, rules, build)
        for binary in needed:
            if binary in builds:
                continue
            # the top-level model is on the longest path, so it builds with several jobs
            width = int(top_jobs) if binary.endswith("/top/Vkb_top") else 1
            extra = {"VERILATOR_JOBS": "1", "TOP_JOBS": top_jobs}
            log = os.path.join(logs, "build", binary[len(build) + 1 :].replace("/", "-") + ".log")
            builds[binary] = Job("build " + binary,
                                 command_job(["make", "-s", "--no-print-directory", binary], log,
                                             fresh_environment(extra), arguments.timeout),
                                 width=width, build=True)
            builds[binary].log = log
            jobs.append(builds[binary])
        # binaries built by their own jobs are taken as they are, so runs sharing one never rebuild it
        keep = sum((["-o", binary] for binary in needed), [])
        log = os.path.join(logs, target + ".log")
        job = Job(target, command_job(["make", "-s", "--no-print-directory", target] + keep, log,
                                      fresh_environment({"VERILATOR_JOBS": "1"}), arguments.timeout),
                  after=[builds[binary] for binary in needed])
        job.log = log
        job.test = True
        jobs.append(job)
    return jobs


def mutant_jobs(arguments):
    rows, waivers = mutants.select(arguments.units, [])
    build = os.path.abspath(os.path.join(ROOT, arguments.mutant_build))
    # the copies build without coverage counters, whatever the caller's COVERAGE
    environment = fresh_environment({"BUILD": build})
    for key in ("COVERAGE", "KB_COVERAGE_DIR"):
        environment.pop(key, None)
    jobs, first = [], {}
    for row in rows:
        def run(row=row):
            return mutants.run_one(row, build, arguments.timeout, jobs=1, environment=environment)
        job = Job("mutant " + row["target"], run, build=True)
        job.row = row
        # an equivalence proof runs eqy for minutes instead of a unit test
        if mutants.has_proof(row):
            job.cost = 450
        # The other mutants of a target start once the first has ended, so that they
        # take every object that their own line leaves alone from the cache.
        elif row["target"] in first:
            job.waits.append(first[row["target"]])
        else:
            first[row["target"]] = job
        jobs.append(job)
    return jobs, rows, waivers


def target_jobs(arguments, environment, logs, listing):
    """One job per make target of a listing, such as the proofs or the lint and elab checks."""
    targets = make_list(listing, environment)
    if not targets:
        sys.exit("pool: make %s names no targets" % listing)
    jobs = []
    for target in targets:
        log = os.path.join(logs, target + ".log")
        job = Job(target, command_job(["make", "-s", "--no-print-directory", target], log, environment,
                                      arguments.timeout))
        job.log = log
        jobs.append(job)
    return jobs


def rank(jobs, slots):
    """Longest chain of work from each job to the end, plus the work it frees for the other
    cores, so the top-level build goes ahead of jobs as long as itself."""
    after = {id(job): [] for job in jobs}
    for job in jobs:
        for before in job.after + job.waits:
            after[id(before)].append(job)
    done = {}

    def chain(job):
        if id(job) not in done:
            done[id(job)] = job.cost / job.width + max([chain(next_job) for next_job in after[id(job)]] or [0])
        return done[id(job)]

    for job in jobs:
        job.rank = chain(job) + sum(next_job.cost for next_job in after[id(job)]) / slots


def memory_available():
    try:
        with open("/proc/meminfo") as handle:
            for line in handle:
                if line.startswith("MemAvailable:"):
                    return int(line.split()[1]) * 1024
    except OSError:
        pass
    return 4 * GB


def schedule(jobs, slots, builds, memory):
    """Starts the ready job of highest rank whenever its cores, a build place and its memory are free."""
    rank(jobs, slots)
    waiting = sorted(jobs, key=lambda job: -job.rank)
    finished = queue.Queue()
    used = {"slots": 0, "builds": 0, "memory": 0}
    running, total, count = [], len(jobs), 0
    started_at = time.time()

    def start(job):
        def body():
            start_time = time.time()
            try:
                result = job.run()
            except Exception as error:  # a crash of the pool itself is a failed job
                result = "fail (%s)" % error
            job.seconds = time.time() - start_time
            finished.put((job, result))
        for key, amount in (("slots", job.width), ("builds", job.build), ("memory", job.memory)):
            used[key] += amount
        running.append(job)
        threading.Thread(target=body, daemon=True).start()

    while waiting or running:
        for job in list(waiting):
            if any(before.result is None for before in job.after + job.waits):
                continue
            # a job whose builds failed does not run
            if any(not str(before.result).startswith("pass") for before in job.after):
                waiting.remove(job)
                job.result = "fail (build)"
                count += 1
                continue
            width = min(job.width, slots)
            fits = used["slots"] + width <= slots
            fits = fits and (not job.build or used["builds"] < builds)
            fits = fits and (used["memory"] + job.memory <= memory or not running)
            if fits:
                job.width = width
                waiting.remove(job)
                start(job)
        if not running:
            break
        job, result = finished.get()
        running.remove(job)
        for key, amount in (("slots", job.width), ("builds", job.build), ("memory", job.memory)):
            used[key] -= amount
        job.result = result
        count += 1
        status = result[0] if isinstance(result, tuple) else result
        minutes, seconds = divmod(int(time.time() - started_at), 60)
        print("[%d/%d %d:%02d] %s %s (%ds)" % (count, total, minutes, seconds, status.split(" (")[0],
                                               job.name, job.seconds), flush=True)


def known_failures():
    known = {}
    if os.path.exists(os.path.join(ROOT, KNOWN)):
        with open(os.path.join(ROOT, KNOWN)) as handle:
            for line in handle:
                if line.strip():
                    known[line.split("\t")[0].strip()] = True
    return known


def tail(path, lines=20):
    try:
        with open(path, errors="replace") as handle:
            return handle.read().rstrip("\n").split("\n")[-lines:]
    except OSError:
        return ["(no log)"]


def report_tests(jobs, known):
    passed = failed = known_failed = 0
    for job in jobs:
        took = "%ds" % job.seconds
        status = job.result
        if job.name in known:
            if status == "pass":
                passed += 1
                print("PASS  %s (%s) is listed as a known failure and now passes: take it off %s" %
                      (job.name, took, KNOWN))
            else:
                known_failed += 1
                print("KNOWN %s (%s) fails as listed in %s" % (job.name, took, KNOWN))
            continue
        if status == "pass":
            passed += 1
            print("PASS  %s (%s)" % (job.name, took))
            continue
        failed += 1
        broken = [before for before in job.after if before.result != "pass"]
        log = broken[0].log if broken else job.log
        print("FAIL  %s (%s, %s), last lines of %s:" % (job.name, took, status, log))
        for line in tail(log):
            print("      " + line)
    print("known failures: %d" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return failed == 0


def report_targets(jobs):
    good = True
    for job in jobs:
        for line in tail(job.log):
            print(line)
        if job.result != "pass":
            good = False
            print("FAIL  %s (%s)" % (job.name, job.result))
    return good


def coverage(known):
    result = subprocess.run(["make", "-s", "--no-print-directory", "coverage-report"], cwd=ROOT,
                            env=fresh_environment(), capture_output=True, text=True)
    print(result.stdout + result.stderr, end="")
    if result.returncode == 0:
        return True
    if "coverage" in known:
        print("KNOWN coverage fails as listed in %s" % KNOWN)
        return True
    return False


def main():
    os.chdir(ROOT)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("parts", nargs="+", choices=["checks", "test", "mutants", "formal", "coverage"])
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="cores the pool keeps busy, the cores this process may use by default")
    parser.add_argument("--builds", type=int, default=0,
                        help="Verilator builds at once, from the free memory when 0")
    parser.add_argument("--top-jobs", type=int, default=4, help="compile jobs of the top-level model")
    parser.add_argument("--units", default="", help="comma-separated units whose mutants run")
    parser.add_argument("--mutant-build", default="build", help="build folder of the mutant copies")
    parser.add_argument("--timeout", type=int, default=2400, help="wall-clock limit per job in seconds")
    arguments = parser.parse_args()

    parts = set(arguments.parts)
    environment = fresh_environment()
    logs = os.path.join(os.environ.get("BUILD", "build"), "logs")
    if "coverage" in parts:
        if not os.environ.get("KB_COVERAGE_DIR"):
            sys.exit("pool: coverage needs the instrumented build of COVERAGE=1, run it through make")
        parts.add("test")
    if "test" in parts and os.environ.get("KB_COVERAGE_DIR"):
        # data of an earlier run would mix with this one
        subprocess.run(["rm", "-rf", os.environ["KB_COVERAGE_DIR"]], check=True)
        os.makedirs(os.environ["KB_COVERAGE_DIR"])

    tests = test_jobs(arguments, environment, logs) if "test" in parts else []
    mutant_list, rows, waivers = mutant_jobs(arguments) if "mutants" in parts else ([], [], {})
    proofs = target_jobs(arguments, environment, logs, "list-formal") if "formal" in parts else []
    checks = target_jobs(arguments, environment, logs, "list-checks") if "checks" in parts else []

    # memory for builds is what is free now, less a margin for the runs beside them
    memory = int(memory_available() * 0.8)
    builds = arguments.builds or max(1, min(arguments.jobs, memory // int(2.5 * GB)))
    print("pool: %d cores, %d builds at once, %.1f GB" % (arguments.jobs, builds, memory / GB), flush=True)
    schedule(checks + tests + mutant_list + proofs, arguments.jobs, builds, memory)

    good = True
    if checks:
        print("\nlint and elab")
        good &= report_targets(checks)
    if proofs:
        print("\nformal")
        good &= report_targets(proofs)
    if mutant_list:
        print("\nmutants")
        results = {job.row["id"]: job.result if isinstance(job.result, tuple) else (str(job.result), job.seconds)
                   for job in mutant_list}
        good &= mutants.report(rows, [results[row["id"]] for row in rows], waivers) == 0
    known = known_failures()
    if "coverage" in parts:
        print("\ncoverage")
        good &= coverage(known)
    if tests:
        print("\ntests")
        good &= report_tests([job for job in tests if getattr(job, "test", False)], known)
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
