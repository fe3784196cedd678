#!/usr/bin/env python3
"""Merge the coverage files of a run_tests.py --coverage run and check them against the targets."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_FILE = "dv/top/pdc_top_cov.sv"
EXCLUSIONS = "dv/coverage_exclusions.tsv"
KNOWN = "dv/coverage_known.tsv"
# arms of if and case statements; the ?: arms are points of their own type
BRANCH_KINDS = ("if", "else", "elsif", "case")


class CoverageError(Exception):
    pass


def read_points(path):
    """Points of a coverage file as (fields, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverageError(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        for name in ("f", "l", "t"):
            if name not in fields:
                raise CoverageError(f"{path}:{number}: point without '{name}'")
        points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    """Source lines of a point, from its S field ("12", "3-5", "2,9")."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_ranges(root, name, columns):
    path = root / name
    rows = run_tests.read_table(path, columns, columns) if path.exists() else []
    for row in rows:
        if not row[-1]:
            raise CoverageError(f"{name}: row without a reason: {' '.join(row)}")
    return rows


def in_range(spec, line):
    first, _, last = spec.partition("-")
    return int(first) <= line <= int(last or first)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="project root")
    parser.add_argument("--build", default="build/cov", help="coverage build folder")
    args = parser.parse_args()
    root = Path(args.root).resolve()
    build = root / args.build
    errors = []

    # every bench built and every test wrote its file
    benches = run_tests.read_benches(root)
    tests = run_tests.read_tests(root)
    for name, bench in benches.items():
        if not (build / "bench" / name / f"V{bench['top']}").exists():
            errors.append(f"bench {name} was not built")
    files = []
    notes = []
    for test in tests:
        data = build / "data" / f"{test['name']}_{test['seed']}.dat"
        if data.exists():
            files.append(data)
        elif test["expect"] == "known":
            # a known failure that stops at an assertion writes no file
            notes.append(f"known failing test {test['name']} seed {test['seed']} wrote no "
                         f"coverage file")
        else:
            errors.append(f"test {test['name']} seed {test['seed']} wrote no coverage file")
    if not files:
        raise CoverageError("no coverage files")

    # merged database and annotated sources for reading the misses
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                   cwd=root, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(merged)], cwd=root, check=True,
                   stdout=subprocess.DEVNULL)
    points = read_points(merged)

    exclusions = read_ranges(root, EXCLUSIONS, 4)
    used = [False] * len(exclusions)
    for file, spec, kind, _ in exclusions:
        if kind not in ("line", "branch"):
            raise CoverageError(f"{EXCLUSIONS}: kind must be line or branch, not '{kind}'")

    def excluded(file, line, kind):
        for index, (ex_file, spec, ex_kind, _) in enumerate(exclusions):
            if ex_file == file and ex_kind == kind and in_range(spec, line):
                used[index] = True
                return True
        return False

    # The instances of a unit are summed. A line is covered when every point on it was hit.
    units = {str(path.relative_to(root)): ({}, {}) for path in sorted(root.glob("rtl/*.v"))}
    user = {}
    summed = {}
    for fields, count in points:
        # Instances of a unit share a key, covergroup points are told apart by their names.
        key = tuple(fields.get(name) for name in ("f", "l", "n", "t", "o", "S"))
        key += (fields.get("h") if fields.get("t") == "covergroup" else None,)
        summed[key] = summed.get(key, 0) + count
    for (file, line, column, kind, label, span, hierarchy), count in summed.items():
        if kind == "covergroup" and file == COVER_FILE:
            # group.point.bin, the instances of a group share their points
            name = hierarchy.split(".")[-2]
            user[name] = user.get(name, 0) + count
            continue
        if file not in units:
            continue
        lines, branches = units[file]
        if kind == "line":
            for number in line_set(span or line):
                if not excluded(file, number, "line"):
                    lines[number] = min(lines.get(number, count), count)
        if kind == "branch" or (kind == "line" and label in BRANCH_KINDS):
            if not excluded(file, int(line), "branch"):
                branches[(line, column, label, span)] = count

    for index, row in enumerate(exclusions):
        if not used[index]:
            errors.append(f"exclusion {' '.join(row[:3])} matches no point")

    # per unit and whole design, and the missed lines and arms for reading
    print(f"{'unit':<24} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    missed = []
    for file, (lines, branches) in units.items():
        figures = [sum(1 for count in lines.values() if count), len(lines),
                   sum(1 for count in branches.values() if count), len(branches)]
        totals = [total + figure for total, figure in zip(totals, figures)]
        missed += [f"{file}:{line}: line" for line in sorted(lines) if not lines[line]]
        missed += [f"{file}:{key[0]}: branch {key[2]} at column {key[1]}"
                   for key in sorted(branches, key=lambda key: int(key[0])) if not branches[key]]
        if not lines and not branches:
            # continuous assignments and instances carry no line points
            print(f"{Path(file).stem:<24} {'no points':>15} {'no points':>15}")
            continue
        flag = "" if (percent(*figures[0:2]) >= LINE_TARGET and
                      percent(*figures[2:4]) >= BRANCH_TARGET) else "  below 90%"
        print(f"{Path(file).stem:<24} {figures[0]:>5}/{figures[1]:<5} {percent(*figures[0:2]):5.1f}%"
              f" {figures[2]:>5}/{figures[3]:<5} {percent(*figures[2:4]):5.1f}%{flag}")
    (build / "missed.txt").write_text("".join(line + "\n" for line in missed))
    design_lines = percent(*totals[0:2])
    design_branches = percent(*totals[2:4])
    print(f"{'design':<24} {totals[0]:>5}/{totals[1]:<5} {design_lines:5.1f}%"
          f" {totals[2]:>5}/{totals[3]:<5} {design_branches:5.1f}%")

    # cover points of the top bench, every point of the source in the database
    source = (root / COVER_FILE).read_text()
    declared = set(re.findall(r"`PDC_POINT\((\w+),", source))
    if not user:
        errors.append(f"no cover points of {COVER_FILE} in the coverage files")
    for name in sorted(declared - set(user)):
        errors.append(f"cover point {name} is not in the coverage files")
    for name in sorted(set(user) - declared):
        errors.append(f"cover point {name} of the coverage files is not declared, points merged")
    print(f"\n{'cover point':<36} {'hits':>8}")
    for name in sorted(user):
        print(f"{name:<36} {user[name]:>8}{'' if user[name] else '  MISSED'}")
    missed_points = [name for name in sorted(user) if not user[name]]
    print(f"{len(user) - len(missed_points)} of {len(user)} cover points hit, "
          f"{len(missed_points)} missed")

    # below target, unless that exact figure is a known miss
    known = {(kind, name): (figure, reason) for kind, name, figure, reason in read_ranges(root, KNOWN, 4)}
    misses = []
    if design_lines < LINE_TARGET:
        misses.append(("design", "lines", f"{design_lines:.1f}"))
    if design_branches < BRANCH_TARGET:
        misses.append(("design", "branches", f"{design_branches:.1f}"))
    misses += [("point", name, "0") for name in sorted(user) if not user[name]]
    for kind, name, figure in misses:
        if (kind, name) in known and known[(kind, name)][0] == figure:
            print(f"known miss: {kind} {name} at {figure}, {known[(kind, name)][1]}")
        else:
            errors.append(f"{kind} {name} at {figure} is below target")
    for kind, name in known:
        if (kind, name) not in [(miss[0], miss[1]) for miss in misses]:
            print(f"note: known miss {kind} {name} is met now")

    print(f"\n{len(files)} coverage files, misses in {(build / 'missed.txt').relative_to(root)}, "
          f"annotated sources in {(build / 'annotated').relative_to(root)}")
    for note in notes:
        print(f"note: {note}")
    for error in errors:
        print(f"error: {error}")
    print("coverage: " + ("FAILED" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, CoverageError, run_tests.TableError,
            subprocess.CalledProcessError) as error:
        print(f"error: {error}")
        print("coverage: FAILED")
        sys.exit(1)
