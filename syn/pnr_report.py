#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout results against the sign-off goals
# =============================================================================

# A missing report or section, a line not understood or a missed goal exits 1.

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_TYPES = {"setup": "max", "hold": "min"}


class ReportError(Exception):
    pass


def read_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        begin = re.match(r"^section (\S+)$", line)
        if begin:
            name = begin.group(1)
            sections[name] = []
            continue
        if re.match(r"^end (\S+)$", line):
            name = None
            continue
        if name is not None:
            sections[name].append(line)
    return sections


def routed_nets(lines):
    counts = {}
    unrouted = []
    for line in lines:
        words = line.split()
        if len(words) == 2 and words[0] in ("signal_nets", "routed_nets"):
            counts[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "unrouted":
            unrouted.append(words[1])
    if set(counts) != {"signal_nets", "routed_nets"} or counts["signal_nets"] == 0:
        raise ReportError("routed_nets section has no net counts")
    return counts["signal_nets"], counts["routed_nets"], unrouted


# Each timing section holds the worst slack of every path group, then the
# worst path of each group. Every line must be one of these forms.
GROUP_HEAD = re.compile(r"^Group\s+Slack$")
GROUP_ROW = re.compile(r"^(\S+)\s+(-?\d+\.\d+)$")
RULE = re.compile(r"^-+$")
PATH_FIELD = re.compile(r"^(Startpoint|Endpoint|Path Group|Path Type|Corner|Scene): (\S+)(?: \(.*\))?$")
# A long start or end name puts its description on the next line.
WRAPPED = re.compile(r"^\s+\(.*\)$")
TABLE_HEAD = re.compile(r"^Fanout\s+Delay\s+Time\s+Description$")
TABLE_ROW = re.compile(r"^\s*(?:\d+\s+)?(?:-?\d+\.\d+\s+){1,2}(?:[\^v]\s+)?\S.*$")
SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")


def group_slacks(lines, section, corner, path_type):
    """Worst slack of each path group, {group: (slack, start, end)}."""
    table = {}
    paths = []
    path = None
    after_point = False
    for number, line in enumerate(lines, 1):
        if after_point and WRAPPED.match(line):
            after_point = False
            continue
        field = PATH_FIELD.match(line)
        after_point = bool(field) and field.group(1) in ("Startpoint", "Endpoint")
        slack = SLACK.match(line)
        row = GROUP_ROW.match(line)
        if not line.strip() or RULE.match(line) or GROUP_HEAD.match(line) or TABLE_HEAD.match(line):
            continue
        if field and field.group(1) == "Startpoint":
            path = {"Startpoint": field.group(2)}
            paths.append(path)
        elif field and path is not None and field.group(1) not in path:
            path[field.group(1)] = field.group(2)
        elif slack and path is not None and "slack" not in path:
            path["slack"] = float(slack.group(1))
        elif row and not paths and row.group(1) not in table:
            table[row.group(1)] = float(row.group(2))
        elif path is not None and TABLE_ROW.match(line):
            continue
        else:
            raise ReportError(f"section {section}, line {number} not understood: {line.strip()!r}")

    if not table:
        raise ReportError(f"section {section} holds no path group")
    groups = {}
    for path in paths:
        missing = {"Endpoint", "Path Group", "Path Type", "slack"} - set(path)
        if missing:
            raise ReportError(f"section {section}: path from {path['Startpoint']} has no {', '.join(sorted(missing))}")
        seen = path.get("Corner", path.get("Scene"))
        if path["Path Type"] != path_type or seen not in (None, corner):
            raise ReportError(f"section {section}: path from {path['Startpoint']} is {path['Path Type']} "
                              f"at {seen}, not {path_type} at {corner}")
        if path["Path Group"] in groups:
            raise ReportError(f"section {section}: two paths of group {path['Path Group']}")
        groups[path["Path Group"]] = (path["slack"], path["Startpoint"], path["Endpoint"])
    if set(groups) != set(table) or any(abs(groups[name][0] - table[name]) > 0.05 for name in table):
        raise ReportError(f"section {section}: group slacks {table} and worst paths "
                          f"{ {name: value[0] for name, value in groups.items()} } disagree")
    return groups


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing router DRC report {path}")
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    count = sum(1 for line in lines if line.strip().startswith("violation type"))
    # A report with text but no marker is in a form this reader does not know.
    if lines and count == 0:
        raise ReportError(f"router DRC report {path} has text but no violation markers")
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", type=Path, help="the flow's report folder")
    args = parser.parse_args()

    signoff = args.reports / "6_signoff.rpt"
    failures = []
    try:
        if not signoff.is_file():
            raise ReportError(f"missing sign-off report {signoff}")
        sections = read_sections(signoff)
        wanted = ["routed_nets"] + [f"{c}_{k}" for k in CORNERS for c in CHECKS]
        for name in wanted:
            if name not in sections:
                raise ReportError(f"sign-off report has no section {name}")

        signal, routed, unrouted = routed_nets(sections["routed_nets"])
        print(f"routed nets          {routed} of {signal}")
        if routed != signal:
            failures.append(f"{signal - routed} nets unrouted, first {unrouted[:5]}")

        violations = drc_count(args.reports / "5_route_drc.rpt")
        print(f"router DRC           {violations}")
        if violations:
            failures.append(f"{violations} router DRC violations")

        for corner in CORNERS:
            for check in CHECKS:
                name = f"{check}_{corner}"
                groups = group_slacks(sections[name], name, corner, PATH_TYPES[check])
                worst = min(groups, key=lambda group: groups[group][0])
                slack, start, end = groups[worst]
                print(f"{check:5} slack {corner:3}      {slack:8.1f} ps  {worst}: {start} -> {end}")
                for group in sorted(groups):
                    print(f"  {group:<18} {groups[group][0]:8.1f} ps")
                for group in sorted(groups):
                    if groups[group][0] < 0:
                        failures.append(f"{check} slack {groups[group][0]:.1f} ps at {corner}, "
                                        f"group {group}: {groups[group][1]} -> {groups[group][2]}")
    except (ReportError, OSError, ValueError) as error:
        print(f"FAIL pnr report: {error}")
        return 1

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print("PASS pnr report")
    return 0


if __name__ == "__main__":
    sys.exit(main())
