#!/usr/bin/env python3
# =============================================================================
# run_check.py : judges one simulation run against its known failure
# =============================================================================

# Prints one line, PASS, XFAIL, XPASS or FAIL, and exits 1 on XPASS or FAIL.
# A listed run is XFAIL only if its log counts exactly the problems that its
# entry expects, in order, and the first of them is on its FAIL line.

import argparse
import re
import sys
from pathlib import Path


class KnownError(Exception):
    pass


# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------

def read_known(path):
    """Entries of a known_failures file: {key: {"expect": [regex, ...], "reason": text}}."""
    known = {}
    key = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        if not raw[0].isspace():
            key = raw.strip()
            if " " in key or key in known:
                raise KnownError(f"{path}:{number}: {key!r} is not a new run name")
            known[key] = {}
            continue
        field, _, value = raw.strip().partition(" ")
        if key is None or field not in ("expect", "reason") or "reason" in known[key]:
            raise KnownError(f"{path}:{number}: expected expect lines and then one reason line under a run")
        if not value.strip():
            raise KnownError(f"{path}:{number}: empty {field}")
        if field == "expect":
            known[key].setdefault("expect", []).append(value.strip())
        else:
            known[key]["reason"] = value.strip()
    for key, entry in known.items():
        if set(entry) != {"expect", "reason"}:
            raise KnownError(f"{path}: {key} needs an expect and a reason line")
        try:
            entry["patterns"] = [re.compile(expect) for expect in entry["expect"]]
        except re.error as error:
            raise KnownError(f"{path}: {key}: expect is no regular expression ({error})")
    return known


# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------

# an $error raised from an RTL file, whichever assertion macro raised it
RTL_ERROR = re.compile(r"^ERROR: (?:\S*/)?rtl/\S+:\d+:")

# a testbench's list of failed checks: "problems: N", then "problem K: text"
PROBLEM_COUNT = re.compile(r"^problems: (\d+)$")
PROBLEM_ITEM = re.compile(r"^problem (\d+): (.*)$")
PROBLEM_ANY = re.compile(r"^problems?\b")


def read_problems(text):
    """The listed problems, None if the log has no list, or an error text."""
    lines = [line for line in text if PROBLEM_ANY.match(line)]
    if not lines:
        return None, ""
    counts = [line for line in lines if PROBLEM_COUNT.match(line)]
    if len(counts) != 1 or lines[0] != counts[0]:
        return None, f"{len(counts)} problem count lines"
    count = int(PROBLEM_COUNT.match(counts[0]).group(1))
    items = []
    for line in lines[1:]:
        match = PROBLEM_ITEM.match(line)
        if not match:
            return None, f"unparsed problem line {line!r}"
        if int(match.group(1)) != len(items) + 1:
            return None, f"problem {match.group(1)} out of order"
        items.append(match.group(2))
    if len(items) != count:
        return None, f"{count} problems counted, {len(items)} listed"
    return items, ""


def judge(log, rc_file, result_name, entry):
    """Returns (verdict, note)."""
    text = log.read_text(errors="replace").splitlines() if log.is_file() else None
    rc = rc_file.read_text().split()[0] if rc_file.is_file() and rc_file.read_text().split() else None
    if text is None:
        return "FAIL", "no log"
    if rc is None:
        return "FAIL", "no exit status, the run did not end"

    result_line = re.compile(rf"^(PASS|FAIL) {re.escape(result_name)}(: .*)?$")
    results = [line for line in text if result_line.match(line)]
    rtl_errors = [line for line in text if RTL_ERROR.match(line)]
    if not results:
        return "FAIL", f"no result line, exit {rc}"
    result = results[-1]

    # RTL assertions fail every run, listed or not
    if rtl_errors:
        return "FAIL", f"RTL assertion errors: {len(rtl_errors)}, first {rtl_errors[0]!r}; {result}"
    if len(results) > 1:
        return "FAIL", f"{len(results)} result lines, last {result!r}"
    problems, broken = read_problems(text)
    if broken:
        return "FAIL", f"problem list not readable: {broken}; {result}"

    passed = result == f"PASS {result_name}"
    if passed and problems:
        return "FAIL", f"PASS line after {len(problems)} problems, first {problems[0]!r}"
    if passed and rc == "0":
        if entry is not None:
            return "XPASS", "listed as a known failure but passes"
        return "PASS", ""
    if passed:
        return "FAIL", f"PASS line but exit {rc}"
    if entry is None:
        return "FAIL", f"{result}, exit {rc}"
    if rc == "0":
        return "FAIL", f"{result} but exit 0"

    # a listed run must fail its expected checks and no other, each expect
    # matching one problem in order, written as a FAIL line
    patterns = entry["patterns"]
    if problems is None:
        return "FAIL", f"listed, but the log counts no problems: {result}"
    if len(problems) != len(patterns):
        return "FAIL", (f"listed with {len(patterns)} expected, but {len(problems)} problems: "
                        + "; ".join(problems))
    if result != f"FAIL {result_name}: {problems[0]}":
        return "FAIL", f"listed, but the FAIL line is not its first problem {problems[0]!r}: {result}"
    for pattern, problem in zip(patterns, problems):
        if not pattern.fullmatch(f"FAIL {result_name}: {problem}"):
            return "FAIL", f"listed, but not with its expected failure: {problem!r}"
    return "XFAIL", f"known issue, {result}" + (f" (+{len(problems) - 1} expected)" if len(problems) > 1 else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", type=Path, required=True, help="known_failures file")
    parser.add_argument("--key", required=True, help="the run's name in that file")
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--rc", type=Path, required=True)
    parser.add_argument("--result", required=True, help="name on the PASS or FAIL line")
    parser.add_argument("--label", required=True, help="how the run is named in the verdict")
    parser.add_argument("--note", default="", help="figures printed beside a pass")
    args = parser.parse_args()

    try:
        known = read_known(args.known)
    except (KnownError, OSError) as error:
        print(f"FAIL {args.label}: {error}")
        return 1
    verdict, note = judge(args.log, args.rc, args.result, known.get(args.key))
    if verdict == "PASS" and args.note:
        note = args.note
    if verdict in ("FAIL", "XPASS"):
        note = f"{note}, see {args.log}"
    print(f"{verdict} {args.label}" + (f": {note}" if note else ""))
    return 0 if verdict in ("PASS", "XFAIL") else 1


if __name__ == "__main__":
    sys.exit(main())
