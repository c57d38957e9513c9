#!/usr/bin/env python3
# RTL coverage over the test suite

import argparse
import os
import re
import subprocess
import sys
import time
from collections import defaultdict

HEADER_RE = re.compile(r"^# SystemC::Coverage-\d+\s*$")
POINT_RE = re.compile(r"^C '(.*)' (\d+)\s*$")
FIELD_RE = re.compile(r"\x01([^\x01\x02]*)\x02([^\x01\x02]*)")
LINES_RE = re.compile(r"^\d+(-\d+)?(,\d+(-\d+)?)*$")
LABEL_RE = re.compile(r"^\s*(c_\w+)\s*:\s*$")


class ParseError(Exception):
    pass


def log(message):
    print(f"coverage: {message}", flush=True)


def test_result(build, test):
    # Take the data file and the verdict that the test run left in its folder
    folder = os.path.join(build, test)
    data = os.path.join(folder, "coverage.dat")
    try:
        with open(os.path.join(folder, "run.log"), errors="replace") as handle:
            passed = any(line.startswith("TEST PASSED") for line in handle)
    except OSError:
        return test, False, "no run log", None
    if not os.path.exists(data):
        return test, passed, "passed" if passed else "failed", None
    return test, passed, "passed" if passed else "failed", data


def parse_points(path):
    # Every line is the header or one point whose key splits into fields with nothing left over
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if HEADER_RE.match(line):
                continue
            match = POINT_RE.match(line)
            where = f"{path}:{number}"
            if not match:
                raise ParseError(f"{where}: not a coverage point: {line.strip()[:80]!r}")
            key = "\x01" + match.group(1).lstrip("\x01")
            pairs = FIELD_RE.findall(key)
            if "".join(f"\x01{name}\x02{value}" for name, value in pairs) != key:
                raise ParseError(f"{where}: key does not split into fields")
            fields = dict(pairs)
            if not fields.get("f") or not fields.get("t"):
                raise ParseError(f"{where}: point without a file or a type")
            if not fields.get("l", "").isdigit() or not LINES_RE.match(fields.get("S", "0")):
                raise ParseError(f"{where}: bad line number {fields.get('l')!r} or range "
                                 f"{fields.get('S')!r}")
            points.append((fields, int(match.group(2))))
    return points


def source_lines(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# Files of the design under measure and of its bound checkers, filled from the file lists
DESIGN_FILES = set()
CHECKER_FILES = set()


def read_list(path):
    with open(path) as handle:
        return [line.strip() for line in handle
                if line.strip() and not line.strip().startswith("//")]


def is_rtl(path):
    return path in DESIGN_FILES and not path.endswith("_chk.sv")


def is_checker(path):
    return path in CHECKER_FILES


def read_exclusions(path):
    # Each entry is file:line or file:first-last, then its reason
    exclusions = defaultdict(set)
    entries = []
    problems = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?$", parts[0])
            if not match or len(parts) < 2:
                problems.append(f"{path}:{number}: needs file:line and a reason")
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if last < first or not os.path.isfile(match.group(1)):
                problems.append(f"{path}:{number}: no such file or an empty line range")
                continue
            exclusions[match.group(1)].update(range(first, last + 1))
            entries.append((f"{path}:{number}", match.group(1), first, last))
    return exclusions, entries, problems


def source_text(path, line):
    try:
        with open(path) as handle:
            return handle.read().splitlines()[line - 1].strip()
    except (OSError, IndexError):
        return "(line not found)"


def score(points, exclusions):
    # Lines: every source line of a line or branch point, hit when one of its points is.
    # Branches: if/else and ?: arms, and every case item.
    lines = defaultdict(int)
    branches = defaultdict(int)
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if not is_rtl(path) or kind not in ("line", "branch"):
            continue
        excluded = exclusions.get(path, set())
        for line in source_lines(fields) - excluded:
            lines[(path, line)] += count
        if kind == "branch" or fields.get("o") == "case":
            if int(fields.get("l", 0)) in excluded:
                continue
            key = (path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            branches[key] += count
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--lists", nargs="+", default=["rtl/obm.f", "rtl/obm_ram_generic.f"])
    parser.add_argument("--checkers", default="rtl/obm_chk.f")
    parser.add_argument("--out", default="coverage")
    parser.add_argument("--prefix", default="")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    for file_list in args.lists:
        DESIGN_FILES.update(read_list(file_list))
    CHECKER_FILES.update(read_list(args.checkers))

    build = os.path.abspath(args.build)
    out = os.path.join(build, args.out)
    os.makedirs(out, exist_ok=True)
    failures = []

    # Collect the data files of the test runs
    results = {}
    for test, passed, state, data in (test_result(build, test) for test in args.tests):
        results[test] = (passed, data)
        log(f"{test}: {state}" + ("" if data else ", no coverage data"))
        if not passed:
            failures.append(f"{test}: test did not pass, see {build}/{test}/run.log")
        elif not data:
            failures.append(f"{test}: wrote no coverage data")

    # Merge the passing tests
    merged_inputs = [data for passed, data in results.values() if passed and data]
    if not merged_inputs:
        log("no coverage data to merge")
        for failure in failures:
            log(f"FAIL {failure}")
        return 1
    started = time.time()
    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + merged_inputs, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(out, "coverage.info"),
                    merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
    log(f"merged {len(merged_inputs)} data files in {time.time() - started:.0f} s")

    exclusions, exclusion_entries, problems = read_exclusions(args.exclusions)
    failures.extend(problems)
    try:
        points = parse_points(merged)
        own_points = {test: parse_points(data) for test, (_, data) in results.items() if data}
    except ParseError as error:
        log(f"FAIL {error}")
        return 1
    lines, branches = score(points, exclusions)

    # Report per file
    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        per_file[path][0] += count > 0
        per_file[path][1] += 1
    for (path, *_), count in branches.items():
        per_file[path][2] += count > 0
        per_file[path][3] += 1
    for path in sorted(per_file):
        line_hit, line_total, branch_hit, branch_total = per_file[path]
        print(f"{path:34} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")

    # Check that every RTL file with logic was measured
    for path in sorted(DESIGN_FILES):
        if not is_rtl(path):
            continue
        with open(path) as handle:
            has_logic = re.search(r"^\s*always", handle.read(), re.M)
        if has_logic and path not in per_file:
            failures.append(f"{path}: no coverage points, no test builds it")

    line_hit = sum(1 for count in lines.values() if count > 0)
    branch_hit = sum(1 for count in branches.values() if count > 0)
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))
    excluded_count = sum(len(v) for v in exclusions.values())
    print(f"{'total':34} {line_hit:5}/{len(lines):<5} {line_pct:5.1f}%"
          f" {branch_hit:5}/{len(branches):<5} {branch_pct:5.1f}%")
    log(f"{excluded_count} source lines excluded, reasons in {args.exclusions}")

    # Report what each passing test reaches alone
    for test in sorted(results):
        passed, data = results[test]
        if not data:
            continue
        own_lines, own_branches = score(own_points[test], exclusions)
        own_line_hit = sum(1 for key, count in own_lines.items() if count > 0 and key in lines)
        own_branch_hit = sum(1 for key, count in own_branches.items()
                             if count > 0 and key in branches)
        note = "" if passed else " (failed, not merged)"
        log(f"alone {test:20} lines {percent(own_line_hit, len(lines)):5.1f}%"
            f" branches {percent(own_branch_hit, len(branches)):5.1f}%{note}")

    # Check the test plan cover points
    with open(args.cover) as handle:
        labels = [m.group(1) for m in (LABEL_RE.match(line) for line in handle) if m]
    cover_counts = defaultdict(int)
    checker_counts = defaultdict(int)
    for fields, count in points:
        if fields.get("t") != "user":
            continue
        if fields.get("f") == args.cover:
            cover_counts[fields.get("o", "")] += count
        elif is_checker(fields.get("f", "")):
            checker_counts[(fields["f"], int(fields["l"]))] += count
    missed = [label for label in labels if cover_counts.get(label, 0) == 0]
    for label in labels:
        state = "hit" if cover_counts.get(label, 0) else "MISSED"
        print(f"cover {label:34} {cover_counts.get(label, 0):10} {state}")
    log(f"cover points: {len(labels) - len(missed)} hit, {len(missed)} missed")

    # Check the checker cover points, each either hit or excluded with a reason
    checker_missed = []
    checker_excluded = []
    for (path, line), count in sorted(checker_counts.items()):
        excluded = line in exclusions.get(path, set())
        if count == 0 and excluded:
            state = "excluded"
            checker_excluded.append((path, line))
        elif count == 0:
            state = "MISSED"
            checker_missed.append((path, line))
        else:
            state = "hit, EXCLUDED" if excluded else "hit"
        print(f"checker {path}:{line:<4} {count:10} {state}  {source_text(path, line)}")
    log(f"checker cover points: {len(checker_counts) - len(checker_missed) - len(checker_excluded)}"
        f" hit, {len(checker_excluded)} excluded, {len(checker_missed)} missed")
    if not checker_counts:
        failures.append("no checker cover points in the coverage data")
    for path, line in checker_missed:
        failures.append(f"checker cover point {path}:{line} never hit and not excluded")
    for (path, line), count in sorted(checker_counts.items()):
        if count and line in exclusions.get(path, set()):
            failures.append(f"checker cover point {path}:{line} is hit but excluded")
    for where, path, first, last in exclusion_entries:
        if is_checker(path) and not any(p == path and first <= line <= last
                                        for p, line in checker_counts):
            failures.append(f"{where}: {path}:{first}-{last} holds no checker cover point "
                            "of these tests")

    print(f"FIGURE {args.prefix}coverage_line {line_pct:.1f} target {args.target:g}")
    print(f"FIGURE {args.prefix}coverage_branch {branch_pct:.1f} target {args.target:g}")
    print(f"FIGURE {args.prefix}cover_points_missed {len(missed)} target 0")
    print(f"FIGURE {args.prefix}checker_cover_points_missed {len(checker_missed)} target 0")

    if line_pct < args.target:
        failures.append(f"line coverage {line_pct:.1f}% is under {args.target:g}%")
    if branch_pct < args.target:
        failures.append(f"branch coverage {branch_pct:.1f}% is under {args.target:g}%")
    for label in missed:
        failures.append(f"cover point {label} never hit")
    for failure in failures:
        log(f"FAIL {failure}")
    if failures:
        return 1
    log("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
