#!/usr/bin/env python3
"""Build the testbenches of dv/benches.tsv and run the tests of dv/tests.tsv."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-fno-dfg", "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "0",
    "+incdir+rtl/include", "+incdir+dv/common", "+incdir+dv/top",
]
C_FLAGS = ["-CFLAGS", "-O1"]
FAIL_MARKS = ("TEST FAILED", "%Error", "Assertion failed")
DEFAULT_TIMEOUT = 300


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
    for name, bench, seed, expect, plusargs in read_table(root / "dv/tests.tsv", 4, 5):
        if expect not in ("pass", "known"):
            raise TableError(f"test {name}: expect must be pass or known, not '{expect}'")
        if not seed.isdigit():
            raise TableError(f"test {name}: seed must be a number, not '{seed}'")
        if (name, seed) in seen:
            raise TableError(f"test {name} seed {seed} listed twice")
        seen.add((name, seed))
        tests.append({"name": name, "bench": bench, "seed": seed,
                      "expect": expect, "plusargs": plusargs.split()})
    return tests


def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def use_ccache(root):
    """Let Verilator's makefiles compile through ccache, kept in build/ccache, when it is there.
    Most of a bench's compile time is the Verilator runtime, which is the same for every bench
    and every mutant."""
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(root / "build/ccache"))


def binary_path(root, bench):
    return root / "build/bench" / bench["name"] / f"V{bench['top']}"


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


def build_bench(root, bench, jobs):
    """Verilate and compile one bench. Returns (ok, seconds, log path)."""
    mdir = root / "build/bench" / bench["name"]
    mdir.mkdir(parents=True, exist_ok=True)
    binary = binary_path(root, bench)
    if binary.exists():
        binary.unlink()
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", bench["top"],
               "-Mdir", f"build/bench/{bench['name']}", "-j", str(jobs), *C_FLAGS]
    for item in bench["files"]:
        command += ["-f", item] if item.endswith(".f") else [item]
    log = mdir / "build.log"
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        with BuildSlot():
            result = subprocess.run(command, cwd=root, stdout=out, stderr=subprocess.STDOUT)
    ok = result.returncode == 0 and binary.exists()
    return ok, time.monotonic() - start, log


def run_test(root, bench, test, timeout):
    """Run one test. Returns (verdict, reason, seconds, log path), verdict pass, fail or timeout."""
    log_dir = root / "build/test"
    log_dir.mkdir(parents=True, exist_ok=True)
    log = log_dir / f"{test['name']}_{test['seed']}.log"
    command = [str(binary_path(root, bench)),
               "+verilator+rand+reset+2",
               f"+verilator+seed+{test['seed']}",
               f"+seed={test['seed']}",
               f"+test={test['name']}",
               *test["plusargs"]]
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
    for line in lines:
        for mark in FAIL_MARKS:
            if mark in line:
                return "fail", line.strip()[:120], seconds, log
    if code != 0:
        return "fail", f"exit code {code}", seconds, log
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return "fail", "no TEST PASSED line", seconds, log
    return "pass", "", seconds, log


def memory_gib():
    try:
        with open("/proc/meminfo") as meminfo:
            for line in meminfo:
                if line.startswith("MemTotal:"):
                    return int(line.split()[1]) // (1024 * 1024)
    except OSError:
        pass
    return 8


def build_all(root, benches, names):
    """Build the named benches in parallel. Returns the set of names that built."""
    if not names:
        return set()
    # Verilator's data-flow optimizer folded the scheduler's wide reductions into expressions
    # nested thousands deep, and g++ needed 11 GiB for one such file even at -O0. With -fno-dfg
    # a compile stays under 1 GiB, so the benches build side by side and share the cores.
    workers = min(cores(), len(names), max(1, memory_gib() // 2))
    jobs = max(1, cores() // workers)
    built = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(build_bench, root, benches[name], jobs): name for name in names}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            ok, seconds, log = future.result()
            if ok:
                built.add(name)
                print(f"BUILD   {name}  {seconds:.1f} s", flush=True)
            else:
                print(f"BUILD   {name}  FAILED, see {log.relative_to(root)}", flush=True)
    return built


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="seconds per test")
    parser.add_argument("--root", default=".", help="project root")
    args = parser.parse_args()
    root = Path(args.root).resolve()

    try:
        benches = read_benches(root)
        tests = read_tests(root)
    except (OSError, TableError) as error:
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

    needed = sorted({test["bench"] for test in selected if test["bench"] in benches})
    built = build_all(root, benches, needed)
    build_failed = len(built) != len(needed)

    passed = failed = known = 0
    bad = False
    runnable = [test for test in selected if test["bench"] in built]
    for test in selected:
        if test["bench"] not in built:
            why = "bench not built" if test["bench"] in benches else "no such bench"
            print(f"FAIL    {test['name']} seed={test['seed']}  {why}", flush=True)
            failed += 1
            bad = True

    with concurrent.futures.ThreadPoolExecutor(max_workers=cores()) as pool:
        futures = {pool.submit(run_test, root, benches[test["bench"]], test, args.timeout): test
                   for test in runnable}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            verdict, reason, seconds, log = future.result()
            label = f"{test['name']} seed={test['seed']}  {seconds:.1f} s"
            if verdict == "pass":
                status = "XPASS" if test["expect"] == "known" else "PASS"
                passed += 1
                print(f"{status:<7} {label}", flush=True)
            elif test["expect"] == "known":
                known += 1
                print(f"KNOWN   {label}  {reason}", flush=True)
            else:
                failed += 1
                bad = True
                print(f"FAIL    {label}  {reason}  ({log.relative_to(root)})", flush=True)

    summary = f"{passed} passed, {failed} failed"
    if known:
        summary += f", {known} known"
    print(summary)
    return 1 if bad or build_failed else 0


if __name__ == "__main__":
    sys.exit(main())
