#!/usr/bin/env python3
# Sign-off figures of a routed layout

import argparse
import math
import re
import sys
from pathlib import Path

GROUPS = ("in2reg", "reg2reg", "reg2out", "in2out")
CORNERS = {"setup": "WC", "hold": "BC"}

ROUTE_LOG = "5_2_route.log"
FINAL_LOG = "6_report.log"
DRC_REPORT = "5_route_drc.rpt"
ANTENNA_REPORT = "drt_antennas.log"
TIMING_REPORT = "obm_timing.txt"

NUMBER = r"-?\d+(?:\.\d+)?"
ERROR_LINE = re.compile(r"^(\[ERROR [A-Z]+-\d+\]|Error:).*$", re.M)


class Report:
    def __init__(self):
        self.rows = []
        self.problems = []

    def fail(self, text):
        self.problems.append(text)

    def row(self, figure, value, target="", met=None):
        if met is None:
            result = "info"
        elif met:
            result = "pass"
        else:
            result = "FAIL"
        self.rows.append((figure, value, target, result))

    def missing(self, figure, target, text=None):
        if text:
            self.fail(text)
        self.rows.append((figure, "missing", target, "FAIL"))

    def read(self, path):
        print(f"pnr-report: reading {path}")
        try:
            return path.read_text(encoding="utf-8", errors="replace")
        except OSError as error:
            self.fail(f"{path}: {error.strerror}")
            return None

    def errors(self, path, text):
        for line in ERROR_LINE.finditer(text):
            self.fail(f"{path.name}: {line.group(0).strip()}")


def last_int(pattern, text):
    found = re.findall(pattern, text, re.M)
    return int(found[-1]) if found else None


def check_routing(report, logs):
    path = logs / ROUTE_LOG
    text = report.read(path)
    if text is None:
        report.missing("unrouted nets", "0")
        return None
    report.errors(path, text)

    # Find the end of detailed routing and the routed-design check after it
    done = [m.end() for m in re.finditer(r"\[INFO DRT-0198\] Complete detail routing\.", text)]
    area = [m.start() for m in re.finditer(r"^Design area \S+ u\S*\^2", text, re.M)]
    nets = last_int(r"^Number of nets:\s+(\d+)", text)
    unrouted = len(re.findall(r"\[WARNING ODB-0232\]", text))
    if "Design has unrouted nets" in text and unrouted == 0:
        unrouted = None

    # Report every gap in the evidence that each net is routed
    finished = bool(done) and bool(area) and area[-1] > done[-1]
    if not done:
        report.fail(f"{path.name}: detailed routing did not complete (no DRT-0198)")
    elif not finished:
        report.fail(f"{path.name}: the routed-design check after detailed routing did not finish")
    if nets is None:
        report.fail(f"{path.name}: no net count from the detailed router")
    if unrouted is None:
        report.fail(f"{path.name}: unrouted nets reported without a count")
    elif unrouted:
        report.fail(f"{path.name}: unrouted nets (ODB-0232): {unrouted}")
    if "DRT-0206" in text:
        report.fail(f"{path.name}: the router found a net with open connections (DRT-0206)")

    routed = finished and nets is not None and unrouted == 0 and "DRT-0206" not in text
    value = "unknown" if unrouted is None else str(unrouted)
    if nets is not None:
        value += f" of {nets} nets"
    report.row("unrouted nets", value, "0", routed)
    return text


def count_entries(report, path, marker, name):
    text = report.read(path)
    if text is None:
        return None
    count = len(re.findall(marker, text, re.M))
    if text.strip() and count == 0:
        report.fail(f"{path.name}: has content but no {name} entry that parses")
        return None
    return count


def check_drc(report, reports, route_text):
    in_report = count_entries(report, reports / DRC_REPORT, r"^violation type:", "violation")
    in_log = None
    if route_text is not None:
        in_log = last_int(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", route_text)
        if in_log is None:
            report.fail(f"{ROUTE_LOG}: no violation count from the detailed router (DRT-0199)")

    # Require both the final DRC report and the last router iteration to be clean
    if in_report is None and in_log is None:
        report.missing("router DRC violations", "0")
        return
    if in_report:
        report.fail(f"{DRC_REPORT}: DRC violations: {in_report}")
    if in_log:
        report.fail(f"{ROUTE_LOG}: DRC violations after the last iteration: {in_log}")
    value = f"{fmt_count(in_report)} (report), {fmt_count(in_log)} (log)"
    report.row("router DRC violations", value, "0", in_report == 0 and in_log == 0)


def check_antennas(report, reports, route_text):
    nets = count_entries(report, reports / ANTENNA_REPORT, r"^Net \S+", "net")
    net_log = pin_log = None
    if route_text is not None:
        net_log = last_int(r"\[INFO ANT-0002\] Found (\d+) net violations", route_text)
        pin_log = last_int(r"\[INFO ANT-0001\] Found (\d+) pin violations", route_text)
        if net_log is None or pin_log is None:
            report.fail(f"{ROUTE_LOG}: no antenna check after routing (ANT-0001, ANT-0002)")

    # Require the antenna report and the last check in the route log to be clean
    if nets is None and net_log is None:
        report.missing("antenna violations", "0")
        return
    if nets:
        report.fail(f"{ANTENNA_REPORT}: nets with antenna violations: {nets}")
    if net_log or pin_log:
        report.fail(f"{ROUTE_LOG}: antenna violations on nets: {net_log}, on pins: {pin_log}")
    value = (f"{fmt_count(nets)} (report), "
             f"{fmt_count(net_log)} nets, {fmt_count(pin_log)} pins (log)")
    report.row("antenna violations", value, "0", nets == 0 and net_log == 0 and pin_log == 0)


def fmt_count(count):
    return "?" if count is None else str(count)


def parse_timing(report, path, text):
    slacks = {check: {} for check in CORNERS}
    corners = {}
    worst = {}
    tns = {}
    check = group = None
    tables = 0
    for number, line in enumerate(text.splitlines(), 1):
        line = line.rstrip()

        # Track the section and the path group of each line
        section = re.match(r"obm: worst (setup|hold) paths per group at corner (\S+)$", line)
        if section:
            check, group = section.group(1), None
            corners[check] = section.group(2)
            continue
        if line.startswith("obm: ") or line.startswith("Startpoint:"):
            check = group = None
            continue
        header = re.match(r"(max|min)_delay/(setup|hold) group (\S+)$", line)
        if header:
            if header.group(2) != check:
                report.fail(f"{path.name}:{number}: group {header.group(3)} "
                            "outside its corner section")
                group = None
                continue
            group = header.group(3)
            if group in slacks[check]:
                report.fail(f"{path.name}:{number}: group {group} reported twice for {check}")
            slacks[check][group] = []
            tables = 0
            continue

        # Read the summary lines of every corner
        summary = re.match(r"(worst slack|tns) (max|min) (\S+)$", line)
        if summary:
            check = group = None
            table = worst if summary.group(1) == "worst slack" else tns
            table[summary.group(2)] = to_float(summary.group(3))
            if table[summary.group(2)] is None:
                report.fail(f"{path.name}:{number}: {summary.group(1)} {summary.group(2)} "
                            f"is not a finite number ({summary.group(3)})")
            continue

        # Read the endpoint slack rows of a group
        if group is None:
            continue
        endpoint = re.search(rf"\s({NUMBER})\s+\((MET|VIOLATED)\)$", line)
        if endpoint:
            slacks[check][group].append((float(endpoint.group(1)), endpoint.group(2)))
        elif line.startswith("Endpoint"):
            tables += 1
            if tables > 1:
                report.fail(f"{path.name}:{number}: group {group} holds a second table, "
                            "so a group header is lost")
        elif line.strip() and not re.match(r"\s*(Required|-+$)", line):
            report.fail(f"{path.name}:{number}: unparsed line in group {group}: "
                        f"{line.strip()[:60]}")
    return slacks, corners, worst, tns


def to_float(text):
    try:
        value = float(text)
    except ValueError:
        return None
    return value if math.isfinite(value) else None


def check_timing(report, reports):
    path = reports / TIMING_REPORT
    text = report.read(path)
    if text is None:
        for check, corner in CORNERS.items():
            report.missing(f"{check} slack at {corner}", ">= 0 ps")
        return
    report.errors(path, text)
    slacks, corners, worst, tns = parse_timing(report, path, text)

    for check, corner in CORNERS.items():
        label = f"{check} slack at {corner}"
        if check not in corners:
            report.missing(label, ">= 0 ps", f"{path.name}: no section of worst {check} paths")
            continue
        if corners[check] != corner:
            report.missing(label, ">= 0 ps", f"{path.name}: {check} section is at corner "
                           f"{corners[check]}, not {corner}")
            continue

        # Check every group, including any the timing script did not name
        groups = slacks[check]
        overall = []
        for group in list(GROUPS) + sorted(set(groups) - set(GROUPS)):
            figure = f"{label}, {group}"
            rows = groups.get(group)
            if rows is None:
                report.missing(figure, ">= 0 ps",
                               f"{path.name}: no {check} paths of group {group}")
                continue
            if not rows:
                report.missing(figure, ">= 0 ps",
                               f"{path.name}: group {group} has no {check} slack that parses")
                continue
            slack, state = min(rows)
            met = slack >= 0 and state == "MET"
            if not met:
                report.fail(f"{path.name}: {check} slack of group {group} at {corner} "
                            f"is {slack:.2f} ps")
            report.row(figure, f"{slack:.2f} ps", ">= 0 ps", met)
            overall.append(slack)
        if len(overall) == len(groups) and set(GROUPS) <= set(groups):
            slack = min(overall)
            report.row(f"{label}, overall", f"{slack:.2f} ps", ">= 0 ps", slack >= 0)
        else:
            report.row(f"{label}, overall", "incomplete", ">= 0 ps", False)

    # Check the worst slack over every corner
    for delay, check in (("max", "setup"), ("min", "hold")):
        figure = f"{check} slack, all corners"
        if worst.get(delay) is None:
            report.missing(figure, ">= 0 ps",
                           f"{path.name}: no worst {check} slack over all corners")
            continue
        slack = worst[delay]
        if slack < 0:
            report.fail(f"{path.name}: worst {check} slack over all corners is {slack:.2f} ps")
        total = f", TNS {tns[delay]:.2f} ps" if tns.get(delay) is not None else ""
        report.row(figure, f"{slack:.2f} ps{total}", ">= 0 ps", slack >= 0)


def check_final(report, logs):
    path = logs / FINAL_LOG
    text = report.read(path)
    if text is None:
        for figure in ("standard cells", "macros", "design area", "utilization"):
            report.missing(figure, "")
        return
    report.errors(path, text)

    # Read the cell counts by type from the last cell type report
    block = text.rpartition("Cell type report:")[2] if "Cell type report:" in text else ""
    counts = {}
    for line in block.splitlines()[1:]:
        entry = re.match(r"\s+(\S.*?)\s+(\d+)\s+\d+\.\d+$", line)
        if not entry:
            break
        counts[entry.group(1)] = int(entry.group(2))
    if "Total" not in counts:
        report.missing("standard cells", "", f"{path.name}: no cell type report that parses")
        report.missing("macros", "")
    else:
        # Leave filler cells out, as the design area does
        macros = counts.get("Macro", 0)
        cells = counts["Total"] - macros - counts.get("Fill cell", 0)
        report.row("standard cells", f"{cells} (without filler)")
        report.row("macros", str(macros))

    area = re.findall(rf"^Design area ({NUMBER}) u\S*\^2 ({NUMBER})% utilization\.", text, re.M)
    if not area:
        report.missing("design area", "", f"{path.name}: no design area line")
        report.missing("utilization", "")
    else:
        report.row("design area", f"{area[-1][0]} um^2")
        report.row("utilization", f"{area[-1][1]} %")


def check_order(report, steps):
    for earlier, later in zip(steps, steps[1:]):
        if not (earlier.exists() and later.exists()):
            continue
        if later.stat().st_mtime < earlier.stat().st_mtime:
            report.fail(f"{later.name}: older than {earlier.name}, so it is from an earlier run")


def print_table(report):
    header = ("figure", "value", "target", "result")
    widths = [max(len(row[i]) for row in report.rows + [header]) for i in range(4)]
    print()
    for row in [header] + report.rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print()


def main():
    parser = argparse.ArgumentParser(description="Check the sign-off figures of a layout.")
    parser.add_argument("logs", type=Path, help="flow log folder of the design")
    parser.add_argument("reports", type=Path, help="flow report folder of the design")
    args = parser.parse_args()

    report = Report()
    route_text = check_routing(report, args.logs)
    check_drc(report, args.reports, route_text)
    check_antennas(report, args.reports, route_text)
    check_timing(report, args.reports)
    check_final(report, args.logs)

    # Reject reports left over from an earlier run, because make pnr-report does not rerun them
    steps = [args.logs / ROUTE_LOG, args.logs / FINAL_LOG, args.reports / TIMING_REPORT]
    check_order(report, steps)
    print_table(report)

    if report.problems:
        print("pnr-report: FAILED")
        for problem in report.problems:
            print(f"  {problem}")
        return 1
    print("pnr-report: every sign-off figure met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
