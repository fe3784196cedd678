#!/usr/bin/env python3
"""Run the one-line RTL faults of dv/mutants.tsv, or draw new candidate rows.

  mutants.py                      run every row with ci=yes
  mutants.py draw --count N --files F... --seed S [--kind control|data]
                                  append N drawn rows with ci=no and no test

Table columns: id, unit, kind (control or data), file, line, old text, new text, test,
ci (yes or no), note. A survivor is accepted only when its note starts with "waived:" (an
equivalent mutant, at most two) or "known:" (a test gap on the known-issues list).
"""

import argparse
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "ci", "note"]
COPIED = ("rtl", "dv")

# Fault operators, in a fixed order. Each is a name, a pattern whose match is the text to
# replace, and the replacement (a string, or a function of the match for the branch swap).
OPERATORS = [
    ("eq", re.compile(r"=="), "!="),
    ("ne", re.compile(r"!="), "=="),
    ("and", re.compile(r"&&"), "||"),
    ("or", re.compile(r"\|\|"), "&&"),
    ("lt", re.compile(r"(?<![<=!>])<(?![<=])"), "<="),
    ("gt", re.compile(r"(?<![\->=<])>(?![>=])"), ">="),
    ("inc", re.compile(r"\+ ?1\b"), lambda m: m.group(0).replace("+", "-")),
    ("dec", re.compile(r"- ?1\b"), lambda m: m.group(0).replace("-", "+")),
    ("not", re.compile(r"!(?!=)"), ""),
    ("inv", re.compile(r"~(?=[\w(\{])"), ""),
    ("bor", re.compile(r"(?<![|])\|(?![|=])"), "&"),
    ("band", re.compile(r"(?<![&])&(?![&=])"), "|"),
    ("index", re.compile(r"\[0\]"), "[1]"),
    ("one", re.compile(r"1'b1"), "1'b0"),
    ("zero", re.compile(r"1'b0"), "1'b1"),
]

SKIP_START = re.compile(
    r"^(`|input\b|output\b|inout\b|module\b|endmodule\b|parameter\b|localparam\b|"
    r"genvar\b|integer\b|function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b|"
    r"for\b|\)|\()")
DECLARATION = re.compile(r"^(wire|reg)\b")
CONTROL_WORDS = {"en", "valid", "vld", "ready", "rdy", "grant", "gnt", "req", "ack", "state",
                 "count", "cnt", "ptr", "full", "empty", "rst", "fresh", "busy", "done", "sel"}


def read_rows(table):
    rows = []
    for number, line in enumerate(table.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) > len(COLUMNS) or len(fields) < 9:
            raise run_tests.TableError(f"{table}:{number}: expected {len(COLUMNS)} columns")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


# run mode

def prepare_copy(root, row):
    """Copy the tree, apply the fault and return the copy, or raise ValueError."""
    copy = root / "build/mutants" / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(root / name, copy / name, symlinks=True)
    shutil.copy2(root / "Makefile", copy / "Makefile")
    for entry in root.iterdir():
        if entry.name not in COPIED + ("Makefile", "build", ".git"):
            (copy / entry.name).symlink_to(entry)

    target = copy / row["file"]
    if row["file"].split("/")[0] not in COPIED or not target.is_file():
        raise ValueError(f"no file {row['file']} in the copy")
    with open(target, newline="") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index < 0 or index >= len(lines) or row["old"] not in lines[index]:
        raise ValueError(f"line gone: {row['file']}:{row['line']} has no '{row['old']}'")
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w", newline="") as handle:
        handle.write("\n".join(lines))
    return copy


def run_mutant(root, row, timeout, server, held):
    """Returns (verdict, detail), verdict killed, survived or error. A build that fails, a test
    that does not end within the timeout and a simulator stopped by a signal are errors,
    because none of them shows that the test saw the fault."""
    try:
        if not row["line"].isdigit():
            raise ValueError("line is not a number")
        copy = prepare_copy(root, row)
        benches = run_tests.read_benches(copy)
        tests = [test for test in run_tests.read_tests(copy) if test["name"] == row["test"]]
        if not tests:
            raise ValueError(f"no test named '{row['test']}'")
        test = tests[0]
        if test["bench"] not in benches:
            raise ValueError(f"no bench named '{test['bench']}'")
    except (OSError, ValueError, run_tests.TableError) as error:
        return "error", str(error)

    # The build takes its own job once it has a build slot.
    bench = benches[test["bench"]]
    server.give(held[0])
    try:
        ok, _, log = run_tests.build_bench(copy, bench, server)
    finally:
        held[0] = server.take()
    if not ok:
        return "error", f"build failed, see {log.relative_to(root)}"
    verdict, reason, _, log = run_tests.run_test(copy, bench, test, timeout)
    if verdict == "timeout":
        return "error", f"{reason}, see {log.relative_to(root)}"
    if verdict == "fail" and reason.startswith("exit code -"):
        return "error", f"simulator stopped by signal {reason[11:]}, see {log.relative_to(root)}"
    if verdict == "fail":
        return "killed", reason
    return "survived", f"{test['name']} seed {test['seed']} passed"


def run_all(root, table, timeout, jobs):
    start = time.monotonic()
    rows = read_rows(table)
    run_tests.use_ccache(root)
    server = run_tests.JobServer(jobs)
    scheduler = run_tests.Scheduler(server)
    times = run_tests.read_times(root)
    benches = run_tests.read_benches(root)
    test_bench = {test["name"]: test["bench"] for test in run_tests.read_tests(root)}
    counts = {"killed": 0, "survived": 0, "waived": 0, "known": 0, "error": 0}
    lock = threading.Lock()

    def report(row, verdict, detail):
        if verdict == "survived" and row["note"].startswith("waived:"):
            verdict = "waived"
        # A survivor that is listed as a known issue is reported but does not fail the run.
        if verdict == "survived" and row["note"].startswith("known:"):
            verdict = "known"
        with lock:
            counts[verdict] += 1
            print(f"{verdict.upper():<9} {row['id']}  {row['file']}:{row['line']}  {detail}",
                  flush=True)

    def task(token, row):
        held = [token]
        try:
            verdict, detail = run_mutant(root, row, timeout, server, held)
        except Exception as error:  # one broken row must not stop the others
            verdict, detail = "error", f"{type(error).__name__}: {error}"
        finally:
            server.give(held[0])
        report(row, verdict, detail)

    # The mutants of the largest benches go first.
    for row in rows:
        if row["ci"] != "yes":
            print(f"{'SKIPPED':<9} {row['id']}  {row['file']}:{row['line']}  ci={row['ci']}",
                  flush=True)
            continue
        bench = test_bench.get(row["test"], "")
        seconds = times.get(("build", bench), 0.0) if bench in benches else 0.0
        scheduler.add(seconds, lambda token, row=row: task(token, row))
    scheduler.run()

    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['waived']} waived, "
          f"{counts['known']} known, {counts['error']} errors")
    print(f"mutants: {jobs} jobs, {time.monotonic() - start:.0f} s")
    failed = counts["survived"] + counts["error"]
    summary = f"{counts['killed']} passed, {failed} failed"
    if counts["waived"]:
        summary += f", {counts['waived']} waived"
    if counts["known"]:
        summary += f", {counts['known']} known"
    print(summary)
    return 1 if failed else 0


# draw mode

def code_part(line):
    """The line without its trailing // comment."""
    position = line.find("//")
    return line if position < 0 else line[:position]


def is_candidate_line(text):
    stripped = text.strip()
    if not stripped or "\t" in text:
        return False
    if SKIP_START.match(stripped):
        return False
    if DECLARATION.match(stripped) and "=" not in stripped:
        return False
    if re.fullmatch(r"(begin|end|else|endcase|default:?)(\s*:\s*\w+)?\s*;?", stripped):
        return False
    # generate conditions on parameters only
    condition = re.search(r"\bif\s*\((.*)\)", stripped)
    if condition and all(re.fullmatch(r"[A-Z][A-Z0-9_]*", name)
                         for name in re.findall(r"[A-Za-z_]\w*", condition.group(1))):
        return False
    return True


def branch_swap(code):
    """Span and text of a swapped ?: on one line, or None."""
    if code.count("?") != 1:
        return None
    start = code.index("?")
    depth = 0
    colon = end = None
    for position in range(start + 1, len(code)):
        char = code[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                if colon is not None:
                    end = position
                break
            depth -= 1
        elif char == ":" and depth == 0 and colon is None:
            colon = position
        elif char in ";," and depth == 0:
            if colon is not None:
                end = position
            break
    if colon is None or end is None:
        return None
    first = code[start + 1:colon].strip()
    second = code[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    stop = colon + 1 + len(code[colon + 1:end].rstrip())
    return start, stop, f"? {second} : {first}"


def range_spans(code):
    """Spans of part-selects such as [WIDTH-1:0], whose bounds are not mutated."""
    spans = []
    stack = []
    for position, char in enumerate(code):
        if char == "[":
            stack.append(position)
        elif char == "]" and stack:
            start = stack.pop()
            if ":" in code[start:position]:
                spans.append((start, position))
    return spans


def faults(line):
    """Every (operator, start, end, replacement) that applies to the code of a line."""
    code = code_part(line)
    ranges = range_spans(code)
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in pattern.finditer(code):
            if any(start < match.start() < end for start, end in ranges):
                continue
            text = replacement(match) if callable(replacement) else replacement
            found.append((name, match.start(), match.end(), text))
    swap = branch_swap(code)
    if swap:
        found.append(("swap", *swap))
    return found


def widen(line, start, end):
    """Grow the span over the neighbouring operands, then until its first occurrence in the
    line is at start, so that the row reads well and applies at the drawn place."""
    word = re.compile(r"[\w']")
    while start > 0 and line[start - 1] == " ":
        start -= 1
    while start > 0 and word.match(line[start - 1]):
        start -= 1
    while end < len(line) and line[end] == " ":
        end += 1
    while end < len(line) and word.match(line[end]):
        end += 1
    while start < end and line[start] == " ":
        start += 1
    while end > start and line[end - 1] == " ":
        end -= 1
    while line.find(line[start:end]) != start:
        if end < len(line):
            end += 1
        else:
            start -= 1
    while line[end - 1] == " " and end < len(line):
        end += 1
    return start, end


def classify(line):
    code = code_part(line)
    words = re.findall(r"[A-Za-z_]\w*", code)
    branch = any(word in ("if", "case", "casez") for word in words)
    parts = {part for word in words for part in word.lower().split("_")}
    if not branch and "data" in parts:
        return "data"
    return "control" if branch or parts & CONTROL_WORDS else "data"


def random_source(seed, size=1 << 18):
    handle = tempfile.NamedTemporaryFile(delete=False)
    block = hashlib.sha256(f"pdc-mutants-{seed}".encode()).digest()
    written = 0
    while written < size:
        handle.write(block)
        written += len(block)
        block = hashlib.sha256(block).digest()
    handle.close()
    return handle.name


def draw(root, table, count, files, seed, unit, kind=""):
    rows = read_rows(table)
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for name in files:
        path = root / name
        in_block = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line
            if in_block:
                if "*/" not in text:
                    continue
                text = text.split("*/", 1)[1]
                in_block = False
            if "/*" in code_part(text):
                in_block = "*/" not in text.split("/*", 1)[1]
                text = text.split("/*", 1)[0]
            if not is_candidate_line(code_part(text)) or not faults(text):
                continue
            if kind and classify(line) != kind:
                continue
            if (name, str(number)) not in taken:
                candidates.append(f"{name}:{number}")
    if not candidates:
        print("error: no candidate lines")
        return 1

    source = random_source(seed)
    try:
        picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(candidates) + "\n", capture_output=True,
                                text=True, check=True).stdout.split()
    finally:
        os.unlink(source)

    numbers = [int(m.group(1)) for row in rows for m in [re.fullmatch(r"m(\d+)", row["id"])] if m]
    next_id = max(numbers, default=0) + 1
    new_rows = []
    for item in picked:
        name, number = item.rsplit(":", 1)
        line = (root / name).read_text().splitlines()[int(number) - 1]
        choice = random.Random(f"{seed}:{item}").choice(faults(line))
        _, start, end, replacement = choice
        old_start, old_end = widen(line, start, end)
        old = line[old_start:old_end]
        new = line[old_start:start] + replacement + line[end:old_end]
        file_unit = unit or re.sub(r"^pdc_", "", Path(name).stem)
        new_rows.append([f"m{next_id:03d}", file_unit, classify(line), name, number,
                         old, new, "", "no", ""])
        next_id += 1

    text = table.read_text()
    with open(table, "a") as handle:
        if text and not text.endswith("\n"):
            handle.write("\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
            print("\t".join(row))
    print(f"{len(new_rows)} rows added to {table}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("mode", nargs="?", default="run", choices=["run", "draw"])
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--root", default=".")
    parser.add_argument("--timeout", type=int, default=run_tests.DEFAULT_TIMEOUT)
    parser.add_argument("--jobs", type=int, default=0, help="processes at a time")
    parser.add_argument("--count", type=int, default=1)
    parser.add_argument("--files", nargs="+", default=[])
    parser.add_argument("--seed", default="1")
    parser.add_argument("--unit", default="", help="unit name for drawn rows")
    parser.add_argument("--kind", default="", choices=["", "control", "data"],
                        help="draw only lines of this kind")
    args = parser.parse_args()
    root = Path(args.root).resolve()
    table = Path(args.table)
    if not table.is_absolute():
        table = root / table

    try:
        if args.mode == "draw":
            if not args.files:
                parser.error("draw needs --files")
            return draw(root, table, args.count, args.files, args.seed, args.unit, args.kind)
        return run_all(root, table, args.timeout, args.jobs or run_tests.default_jobs())
    except (OSError, run_tests.TableError) as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1


if __name__ == "__main__":
    sys.exit(main())
