#!/usr/bin/env python3
"""Build the testbenches of dv/benches.tsv and run the tests of dv/tests.tsv."""

import argparse
import heapq
import itertools
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

# Output splitting as measured on the top bench: 8000 and 800 cost a fifth more compile time,
# and 50000 and 5000 leave one file of 47 s where the longest is 29 s now.
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-fno-dfg", "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "0",
    "+incdir+rtl/include", "+incdir+dv/common", "+incdir+dv/top",
]
C_FLAGS = ["-CFLAGS", "-O1"]

# --coverage builds into build/cov with line and branch coverage and the covergroups, and
# each test writes its own coverage file, which scripts/coverage.py merges.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
BUILD_DIR = "build"
FAIL_MARKS = ("TEST FAILED", "%Error", "Assertion failed")
# A failing run is known by the first line of its log that reports a failure, error lines of
# the benches included, or by the reason the runner gives when no such line exists.
FAILURE_LINE = re.compile(r"TEST FAILED|%Error|%Fatal|Assertion failed|\bERROR\b|\bmismatch: ")
DEFAULT_TIMEOUT = 300
TIMES_FILE = "scripts/run_times.tsv"

# first guesses for work that has no measured time yet
GUESS_BUILD = 60.0
GUESS_TEST = 2.0


class TableError(Exception):
    pass


def read_table(path, min_columns, columns):
    """Rows of a tab-separated table, skipping blank lines and # comments."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) < min_columns or len(fields) > columns:
            raise TableError(f"{path}:{number}: expected {columns} tab-separated columns")
        rows.append([field.strip() for field in fields] + [""] * (columns - len(fields)))
    return rows


def read_benches(root):
    benches = {}
    for name, top, files in read_table(root / "dv/benches.tsv", 3, 3):
        if name in benches:
            raise TableError(f"bench {name} listed twice")
        benches[name] = {"name": name, "top": top, "files": files.split()}
    return benches


def read_tests(root):
    tests = []
    seen = set()
    for name, bench, seed, expect, plusargs, failure in read_table(root / "dv/tests.tsv", 4, 6):
        if expect not in ("pass", "known"):
            raise TableError(f"test {name}: expect must be pass or known, not '{expect}'")
        if (expect == "known") != bool(failure):
            raise TableError(f"test {name} seed {seed}: a known test, and only a known test, "
                             "names the failure it is known for")
        try:
            failure = re.compile(failure) if failure else None
        except re.error as error:
            raise TableError(f"test {name} seed {seed}: failure '{failure}': {error}") from None
        if not seed.isdigit():
            raise TableError(f"test {name}: seed must be a number, not '{seed}'")
        if (name, seed) in seen:
            raise TableError(f"test {name} seed {seed} listed twice")
        seen.add((name, seed))
        tests.append({"name": name, "bench": bench, "seed": seed, "expect": expect,
                      "plusargs": plusargs.split(), "failure": failure})
    return tests


def read_times(root):
    """Measured seconds of earlier runs, keyed (build, bench) and (test, name, seed)."""
    times = {}
    path = root / TIMES_FILE
    if not path.exists():
        return times
    for kind, name, seed, seconds in read_table(path, 4, 4):
        key = ("build", name) if kind == "build" else ("test", name, seed)
        times[key] = float(seconds)
    return times


def write_times(root, times):
    lines = ["# kind\tname\tseed\tseconds, written by run_tests.py --save-times"]
    for key in sorted(times, key=lambda key: (key[0], -times[key], key[1:])):
        seed = key[2] if key[0] == "test" else ""
        lines.append(f"{key[0]}\t{key[1]}\t{seed}\t{times[key]:.1f}")
    (root / TIMES_FILE).write_text("\n".join(lines) + "\n")


def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def default_jobs():
    """PDC_JOBS if set, else every core, or half of them on a machine shared through
    PDC_BUILD_LOCK_DIR."""
    if os.environ.get("PDC_JOBS"):
        return max(1, int(os.environ["PDC_JOBS"]))
    if os.environ.get("PDC_BUILD_LOCK_DIR"):
        return max(2, cores() // 2)
    return cores()


def use_ccache(root):
    """Compile through ccache, kept in build/ccache unless CCACHE_DIR says otherwise. The
    Verilator runtime is the same for every bench, and a mutant copy changes a few files."""
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(root / "build/ccache"))


def binary_path(root, bench):
    return root / BUILD_DIR / "bench" / bench["name"] / f"V{bench['top']}"


class JobServer:
    """A GNU make jobserver: a pipe that holds one byte for every free job. A step of ours
    (verilation, a test) holds one byte while it runs, and so does each bench's make, which
    takes further bytes for its parallel compiles. So everything together runs at most
    `jobs` processes at a time."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * jobs)

    def take(self):
        # make turns the pipe non-blocking, so we wait for a byte before reading it
        while True:
            select.select([self.read_fd], [], [])
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def give(self, token):
        os.write(self.write_fd, token)

    def make_env(self):
        env = dict(os.environ)
        env["MAKEFLAGS"] = f"-j{self.jobs} --jobserver-auth={self.read_fd},{self.write_fd}"
        env.pop("MAKELEVEL", None)
        return env

    def fds(self):
        return (self.read_fd, self.write_fd)


class BuildSlot:
    """One of PDC_BUILD_SLOTS machine-wide build slots, taken with flock on a file in
    PDC_BUILD_LOCK_DIR. Several checkouts built on one machine share its memory this way.
    Without PDC_BUILD_LOCK_DIR nothing is locked."""

    def __init__(self):
        self.handle = None

    def __enter__(self):
        lock_dir = os.environ.get("PDC_BUILD_LOCK_DIR")
        if not lock_dir:
            return self
        import fcntl
        slots = max(1, int(os.environ.get("PDC_BUILD_SLOTS", "2")))
        Path(lock_dir).mkdir(parents=True, exist_ok=True)
        while True:
            for slot in range(slots):
                handle = open(Path(lock_dir) / f"slot{slot}.lock", "w")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                    self.handle = handle
                    return self
                except OSError:
                    handle.close()
            time.sleep(2)

    def __exit__(self, *exc):
        if self.handle:
            self.handle.close()
        return False


class RuntimeOnce:
    """The Verilator runtime objects are the same for every bench. The first bench to finish
    verilation compiles them alone, and the others wait for it, so that they find them in
    ccache instead of compiling them side by side."""

    def __init__(self):
        self.lock = threading.Lock()
        self.done = False

    def compile(self, mdir, makefile, server, out):
        with self.lock:
            if self.done:
                return
            self.done = True
            extra = mdir / "runtime.mk"
            extra.write_text("pdc_runtime: $(VK_GLOBAL_OBJS)\n")
            subprocess.run(["make", "-C", str(mdir), "-f", makefile, "-f", extra.name,
                            "pdc_runtime"], env=server.make_env(), stdout=out,
                           stderr=subprocess.STDOUT, pass_fds=server.fds())


RUNTIME = RuntimeOnce()


def build_bench(root, bench, server):
    """Verilate and compile one bench on one job of the server, and more for the make. The
    machine-wide build slot comes first, so that no job waits on it. Returns (ok, seconds,
    log path)."""
    mdir = root / BUILD_DIR / "bench" / bench["name"]
    mdir.mkdir(parents=True, exist_ok=True)
    binary = binary_path(root, bench)
    if binary.exists():
        binary.unlink()
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", bench["top"],
               "-Mdir", str(mdir.relative_to(root)), *C_FLAGS]
    for item in bench["files"]:
        command += ["-f", item] if item.endswith(".f") else [item]
    makefile = f"V{bench['top']}.mk"
    log = mdir / "build.log"
    with open(log, "w") as out, BuildSlot():
        token = server.take()
        start = time.monotonic()
        try:
            out.write(" ".join(command) + "\n")
            out.flush()
            result = subprocess.run(command, cwd=root, stdout=out, stderr=subprocess.STDOUT)
            if result.returncode == 0:
                RUNTIME.compile(mdir, makefile, server, out)
                out.flush()
                result = subprocess.run(["make", "-C", str(mdir), "-f", makefile],
                                        env=server.make_env(), stdout=out,
                                        stderr=subprocess.STDOUT, pass_fds=server.fds())
        finally:
            server.give(token)
        seconds = time.monotonic() - start
    ok = result.returncode == 0 and binary.exists()
    return ok, seconds, log


def run_test(root, bench, test, timeout):
    """Run one test. Returns (verdict, reason, seconds, log path), verdict pass, fail or timeout.
    The reason of a failure is its first failing line, or the exit code of a run stopped by a
    signal or one that failed without such a line."""
    log_dir = root / BUILD_DIR / "test"
    log_dir.mkdir(parents=True, exist_ok=True)
    log = log_dir / f"{test['name']}_{test['seed']}.log"
    command = [str(binary_path(root, bench)),
               "+verilator+rand+reset+2",
               f"+verilator+seed+{test['seed']}",
               f"+seed={test['seed']}",
               f"+test={test['name']}",
               *test["plusargs"]]
    if BUILD_DIR != "build":
        data = root / BUILD_DIR / "data" / f"{test['name']}_{test['seed']}.dat"
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=root, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"no end after {timeout} s", time.monotonic() - start, log
    seconds = time.monotonic() - start
    lines = log.read_text(errors="replace").splitlines()
    if code < 0:
        return "fail", f"exit code {code}", seconds, log
    if any(mark in line for line in lines for mark in FAIL_MARKS):
        first = next(line.strip() for line in lines if FAILURE_LINE.search(line))
        return "fail", first, seconds, log
    if code != 0:
        return "fail", f"exit code {code}", seconds, log
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return "fail", "no TEST PASSED line", seconds, log
    return "pass", "", seconds, log


class Scheduler:
    """Runs tasks on threads, longest expected first, each once a job of the server is free.
    A task may queue further tasks, as a bench build queues its tests."""

    def __init__(self, server):
        self.server = server
        self.ready = []
        self.running = 0
        self.order = itertools.count()
        self.changed = threading.Condition()

    def add(self, seconds, task):
        with self.changed:
            heapq.heappush(self.ready, (-seconds, next(self.order), task))
            self.changed.notify_all()

    def run(self):
        while True:
            with self.changed:
                while not self.ready and self.running:
                    self.changed.wait()
                if not self.ready:
                    return
            token = self.server.take()
            with self.changed:
                _, _, task = heapq.heappop(self.ready)
                self.running += 1
            threading.Thread(target=self._run, args=(task, token), daemon=True).start()

    def _run(self, task, token):
        try:
            task(token)
        finally:
            with self.changed:
                self.running -= 1
                self.changed.notify_all()


class Run:
    """One make test: builds, then each bench's tests as soon as that bench is built."""

    def __init__(self, root, benches, tests, times, timeout, jobs):
        self.root = root
        self.benches = benches
        self.times = times
        self.timeout = timeout
        self.server = JobServer(jobs)
        self.scheduler = Scheduler(self.server)
        self.lock = threading.Lock()
        self.measured = {}
        self.counts = {"passed": 0, "failed": 0, "known": 0}
        self.bad = False
        self.tests_of = {}
        for test in tests:
            self.tests_of.setdefault(test["bench"], []).append(test)

    def report(self, line, verdict=None, key=None, seconds=None):
        with self.lock:
            if verdict:
                self.counts[verdict] += 1
                self.bad = self.bad or verdict == "failed"
            if key:
                self.measured[key] = seconds
            print(line, flush=True)

    def start(self):
        for name, tests in self.tests_of.items():
            if name not in self.benches:
                for test in tests:
                    self.report(f"FAIL    {test['name']} seed={test['seed']}  no such bench",
                                "failed")
                continue
            seconds = self.times.get(("build", name), GUESS_BUILD)
            self.scheduler.add(seconds, lambda token, name=name: self.build(token, name))

    def build(self, token, name):
        self.server.give(token)
        try:
            ok, seconds, log = build_bench(self.root, self.benches[name], self.server)
            reason = f"see {log.relative_to(self.root)}"
        except Exception as error:
            ok, reason = False, f"{type(error).__name__}: {error}"
        if not ok:
            self.report(f"BUILD   {name}  FAILED, {reason}")
            for test in self.tests_of[name]:
                self.report(f"FAIL    {test['name']} seed={test['seed']}  bench not built",
                            "failed")
            with self.lock:
                self.bad = True
            return
        self.report(f"BUILD   {name}  {seconds:.1f} s", key=("build", name), seconds=seconds)
        for test in self.tests_of[name]:
            key = ("test", test["name"], test["seed"])
            self.scheduler.add(self.times.get(key, GUESS_TEST),
                               lambda token, test=test: self.test(token, test))

    def test(self, token, test):
        try:
            bench = self.benches[test["bench"]]
            verdict, reason, seconds, log = run_test(self.root, bench, test, self.timeout)
        except Exception as error:
            self.report(f"FAIL    {test['name']} seed={test['seed']}  "
                        f"{type(error).__name__}: {error}", "failed")
            return
        finally:
            self.server.give(token)
        label = f"{test['name']} seed={test['seed']}  {seconds:.1f} s"
        key = ("test", test["name"], test["seed"])
        if verdict == "pass":
            status = "XPASS" if test["expect"] == "known" else "PASS"
            self.report(f"{status:<7} {label}", "passed", key, seconds)
        elif test["failure"] and test["failure"].search(reason):
            self.report(f"KNOWN   {label}  {reason[:120]}", "known", key, seconds)
        else:
            expected = f", known for /{test['failure'].pattern}/" if test["failure"] else ""
            self.report(f"FAIL    {label}  {reason[:120]}{expected}  "
                        f"({log.relative_to(self.root)})", "failed", key, seconds)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="seconds per test")
    parser.add_argument("--root", default=".", help="project root")
    parser.add_argument("--jobs", type=int, default=0, help="processes at a time")
    parser.add_argument("--coverage", action="store_true",
                        help="coverage builds and runs in build/cov")
    parser.add_argument("--save-times", action="store_true",
                        help=f"write the measured times into {TIMES_FILE}")
    args = parser.parse_args()
    root = Path(args.root).resolve()
    start = time.monotonic()
    if args.coverage:
        global BUILD_DIR
        BUILD_DIR = "build/cov"
        VERILATOR_FLAGS.extend(COVERAGE_FLAGS)

    try:
        benches = read_benches(root)
        tests = read_tests(root)
        times = read_times(root)
    except (OSError, ValueError, TableError) as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    use_ccache(root)
    pattern = re.compile(args.tests) if args.tests else None
    selected = [test for test in tests if pattern is None or pattern.search(test["name"])]
    if not selected:
        print(f"error: no test matches '{args.tests}'")
        print("0 passed, 0 failed")
        return 1

    jobs = args.jobs or default_jobs()
    run = Run(root, benches, selected, times, args.timeout, jobs)
    run.start()
    run.scheduler.run()

    if args.save_times:
        write_times(root, {**times, **run.measured})
    counts = run.counts
    missing = len(selected) - sum(counts.values())
    if missing:
        print(f"error: {missing} tests have no result")
        counts["failed"] += missing
        run.bad = True
    print(f"test: {jobs} jobs, {time.monotonic() - start:.0f} s")
    summary = f"{counts['passed']} passed, {counts['failed']} failed"
    if counts["known"]:
        summary += f", {counts['known']} known"
    print(summary)
    return 1 if run.bad else 0


if __name__ == "__main__":
    sys.exit(main())
