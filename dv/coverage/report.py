#!/usr/bin/env python3
# =============================================================================
# report.py : merge test coverage and check it against the plan
# =============================================================================
"""Merge the coverage data of the tests and report lines, branches and cover points.

The data files come from benches built with run_tests.py --coverage. They
are merged with verilator_coverage, exclusions are applied, and the lines
and branches of the design files are totalled per unit. The target fails
below the line or branch goal, on a cover point of the plan that is not hit
(unless it is listed in known.txt with a reason) or not found, on an
exclusion without a reason or that matches nothing, on a missing or
unparsable data file, and on a failed test.
"""

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys
from pathlib import Path

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

# Longest prefix first, so that mnm_loop_post is not taken for mnm_loop
UNITS = ["mnm_loop_post", "mnm_acqcorr", "mnm_acqctl", "mnm_codegen", "mnm_trkeng", "mnm_trk",
         "mnm_tbase", "mnm_snap", "mnm_loop", "mnm_host", "mnm_pwr", "mnm_fe"]
UNIT_ALIASES = {"mnm_trk": "mnm_trkeng"}
PLAN_ROW = re.compile(r"``(c_\w+)``\s+``(mnm_\w+_chk)``")


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
def parse_data(path):
    """Return a list of (fields, count) for every point of one data file."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, line in enumerate(data, 2):
            if not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\s*", line)
            if not match:
                raise ValueError(f"{path}:{number}: unreadable point")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if not {"f", "l", "t"} <= fields.keys():
                raise ValueError(f"{path}:{number}: point without file, line or type")
            points.append((fields, int(match.group(2))))
    return points


def checker_of(fields):
    """Checker module of a cover point, without the suffix that Verilator
    gives a module elaborated with other parameter values."""
    return re.sub(r"__\w+$", "", fields.get("page", "").split("/", 1)[-1])


def design_path(root, name):
    """File of a point relative to the repository root."""
    return os.path.relpath(os.path.normpath(root / name), root)


def unit_of(path):
    stem = Path(path).name
    for unit in UNITS:
        if stem.startswith(unit):
            return UNIT_ALIASES.get(unit, unit)
    parts = Path(path).parts
    if len(parts) > 2 and parts[1] == "common":
        return "common"
    return "mnm_top"


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Each line: file pattern, lines (* or N or N-M), reason."""
    exclusions = []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or not fields[2].strip():
            errors.append(f"{path}:{number}: exclusion without a reason")
            continue
        pattern, lines, reason = fields
        if lines == "*":
            first, last = 0, sys.maxsize
        elif re.fullmatch(r"\d+(-\d+)?", lines):
            first, _, end = lines.partition("-")
            first, last = int(first), int(end or first)
        else:
            errors.append(f"{path}:{number}: lines must be *, N or N-M")
            continue
        exclusions.append({"where": f"{path.name}:{number}", "pattern": pattern, "first": first,
                           "last": last, "reason": reason.strip(), "lines": 0, "branches": 0})
    return exclusions, errors


def excluded_by(exclusions, path, line):
    for exclusion in exclusions:
        if fnmatch.fnmatch(path, exclusion["pattern"]) and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
def read_plan(path):
    """Cover points of the plan's table, as (checker, name) pairs."""
    planned = []
    for line in path.read_text().splitlines():
        match = PLAN_ROW.search(line)
        if match:
            planned.append((match.group(2), match.group(1)))
    return planned


def read_known(path):
    """Cover points listed as known misses, with their reasons."""
    known, errors = {}, []
    if not path.exists():
        return known, errors
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            errors.append(f"{path.name}:{number}: a known miss needs a checker, a name and a reason")
            continue
        known[(fields[0], fields[1])] = fields[2]
    return known, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    root_default = Path(__file__).resolve().parent.parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=root_default, help="repository root")
    parser.add_argument("--data", type=Path, required=True, help="folder of <test>.dat files")
    parser.add_argument("--results", type=Path, action="append", default=[],
                        help="name and status per test from run_tests.py, may be repeated")
    parser.add_argument("--exclusions", type=Path, help="default dv/coverage/exclusions.txt")
    parser.add_argument("--plan", type=Path, help="default doc/verification.rst")
    parser.add_argument("--known", type=Path, help="default dv/coverage/known.txt")
    args = parser.parse_args()

    root = args.root.resolve()
    exclusions_path = args.exclusions or root / "dv/coverage/exclusions.txt"
    plan_path = args.plan or root / "doc/verification.rst"
    known_path = args.known or root / "dv/coverage/known.txt"
    problems = []

    # Tests and their data
    data_files = sorted(args.data.glob("*.dat")) if args.data.is_dir() else []
    data_files = [path for path in data_files if path.name != "merged.dat"]
    for results in args.results:
        if not results.exists():
            problems.append(f"no test results in {results}")
        else:
            for line in results.read_text().splitlines():
                name, _, status = line.partition("\t")
                if status == "known":
                    print(f"known failure, listed in its test list: {name}")
                elif status != "pass":
                    problems.append(f"test {name}: {status}")
                elif not (args.data / f"{name}.dat").exists():
                    problems.append(f"test {name}: no coverage data file")
    if not data_files:
        problems.append(f"no coverage data files in {args.data}")
        for problem in problems:
            print(f"FAIL {problem}")
        sys.exit(1)

    # Merge with the simulator's own tool, then read the merged points
    merged = args.data / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        print(result.stdout + result.stderr)
        print("FAIL verilator_coverage could not merge the data files")
        sys.exit(1)
    try:
        points = parse_data(merged)
        per_test = {path.stem: parse_data(path) for path in data_files}
    except (ValueError, UnicodeDecodeError) as error:
        print(f"FAIL {error}")
        sys.exit(1)

    exclusions, errors = read_exclusions(exclusions_path)
    problems.extend(errors)

    # A code point counts once over every instance, hit if any instance hit it
    code = {}
    covers = {}
    for fields, count in points:
        path = design_path(root, fields["f"])
        if fields["t"] == "user":
            key = (checker_of(fields), fields.get("o", ""))
            covers[key] = covers.get(key, 0) + count
            continue
        if fields["t"] not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        code[key] = code.get(key, 0) + count

    hit_by = collections.defaultdict(list)
    for test, test_points in sorted(per_test.items()):
        for fields, count in test_points:
            if fields["t"] == "user" and count:
                hit_by[(checker_of(fields), fields.get("o", ""))].append(test)

    # Lines and branches per unit
    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(list)
    for (path, line, _column, kind, _label), count in code.items():
        exclusion = excluded_by(exclusions, path, line)
        if exclusion:
            exclusion["lines" if kind == "line" else "branches"] += 1
            continue
        unit = unit_of(path)
        totals[unit][kind][1] += 1
        if count:
            totals[unit][kind][0] += 1
        else:
            missed[path].append(line)

    print(f"Coverage of {len(data_files)} tests (a point is hit at a count of 1 or more)\n")
    print(f"{'Unit':<16} {'Lines':>16} {'Branches':>18}")
    grand = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(totals):
        row = totals[unit]
        for kind in grand:
            grand[kind][0] += row[kind][0]
            grand[kind][1] += row[kind][1]
        print(f"{unit:<16} {row['line'][0]:>6}/{row['line'][1]:<6} {percent(*row['line']):5.1f} %"
              f" {row['branch'][0]:>6}/{row['branch'][1]:<6} {percent(*row['branch']):5.1f} %")
    line_total = percent(*grand["line"])
    branch_total = percent(*grand["branch"])
    print(f"{'total':<16} {grand['line'][0]:>6}/{grand['line'][1]:<6} {line_total:5.1f} %"
          f" {grand['branch'][0]:>6}/{grand['branch'][1]:<6} {branch_total:5.1f} %")
    if line_total < LINE_GOAL:
        problems.append(f"line coverage {line_total:.1f} % is under {LINE_GOAL:.0f} %")
    if branch_total < BRANCH_GOAL:
        problems.append(f"branch coverage {branch_total:.1f} % is under {BRANCH_GOAL:.0f} %")

    # Exclusions
    print("\nExclusions")
    for exclusion in exclusions:
        print(f"  {exclusion['where']}: {exclusion['pattern']} "
              f"{'all' if exclusion['last'] == sys.maxsize else str(exclusion['first']) + '-' + str(exclusion['last'])}"
              f", {exclusion['lines']} line and {exclusion['branches']} branch points, {exclusion['reason']}")
        if exclusion["lines"] + exclusion["branches"] == 0:
            problems.append(f"exclusion {exclusion['where']} matches no point")

    # Cover points of the plan
    print("\nCover points")
    planned = read_plan(plan_path) if plan_path.exists() else []
    known, known_errors = read_known(known_path)
    problems.extend(known_errors)
    for point in sorted(set(known) - set(planned)):
        problems.append(f"known miss {point[0]}.{point[1]} is not in the plan")
    if not planned:
        problems.append(f"no cover points found in {plan_path}")
    for checker, name in planned:
        if (checker, name) not in covers:
            print(f"  MISSING {checker}.{name}")
            problems.append(f"cover point {checker}.{name} is not in the coverage data")
            continue
        count = covers[(checker, name)]
        tests = hit_by.get((checker, name), [])
        shown = ", ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
        print(f"  {'hit ' if count else 'MISS'} {checker}.{name} {count}" + (f" ({shown})" if tests else ""))
        if (checker, name) in known:
            if count:
                print(f"    listed as a known miss but hit, so remove it from {known_path.name}")
            else:
                print(f"    known miss: {known[(checker, name)]}")
        elif not count:
            problems.append(f"cover point {checker}.{name} is not hit")
    for checker, name in sorted(set(covers) - set(planned)):
        problems.append(f"cover point {checker}.{name} is not in the plan")

    # Missed lines, for the record
    report = args.data / "missed.txt"
    with open(report, "w") as out:
        for path in sorted(missed):
            out.write(f"{path}: {' '.join(str(line) for line in sorted(set(missed[path])))}\n")
    print(f"\nMissed points by file and line in {report}")

    for problem in problems:
        print(f"FAIL {problem}")
    print("coverage " + ("failed" if problems else "passed"))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
