#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout results against the sign-off goals
# =============================================================================

# A missing report or section, an unparsed section or a missed goal exits 1.

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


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


def worst_path(lines, section):
    text = "\n".join(lines)
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if not (start and end and slack):
        raise ReportError(f"section {section} holds no timed path")
    return float(slack.group(1)), start.group(1), end.group(1)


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
                slack, start, end = worst_path(sections[name], name)
                print(f"{check:5} slack {corner:3}      {slack:8.1f} ps  {start} -> {end}")
                if slack < 0:
                    failures.append(f"{check} slack {slack:.1f} ps at {corner}")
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
