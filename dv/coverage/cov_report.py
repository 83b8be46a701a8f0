#!/usr/bin/env python3
# =============================================================================
# cov_report.py : RTL line, branch and cover point report
# =============================================================================

import argparse
import hashlib
import re
import sys
from collections import defaultdict
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(path):
    """Coverage points keyed by their fields, counts summed over records."""
    points = defaultdict(int)
    fields_of = {}
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = RECORD.match(line)
        if not match:
            sys.exit(f"coverage: line {number} of {path} not understood: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        kind = fields.get("t", "")
        if kind in ("line", "branch"):
            key = (kind, fields.get("f", ""), fields.get("l", ""), fields.get("n", ""), fields.get("o", ""))
        elif kind == "covergroup":
            key = (kind, fields.get("h", ""))
        else:
            continue
        points[key] += int(match.group(2))
        fields_of[key] = fields
    return points, fields_of


def normal(text):
    return " ".join(text.split())


def digest(lines):
    return hashlib.sha256("\n".join(normal(line) for line in lines).encode()).hexdigest()[:12]


def read_exclusions(path, root):
    """Rows of FILE KIND REASON, each followed by its at, lines and digest
    lines, and rows of cover BIN REASON. A file row's lines are found by the
    text of its first line; problems lists every row that no longer fits."""
    heads = []
    listed = {}
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        if line[0].isspace():
            field, _, value = text.partition(" ")
            if not heads or field not in ("at", "lines", "digest") or field in heads[-1][1]:
                sys.exit(f"coverage: exclusion line {number} is no at, lines or digest line of a file row: {text}")
            heads[-1][1][field] = value.strip()
            continue
        words = text.split(None, 2)
        if words[0] == "cover":
            if len(words) < 3 or words[1].count(".") != 2:
                sys.exit(f"coverage: exclusion {number} needs cover GROUP.POINT.BIN REASON: {text}")
            listed[words[1]] = (words[2], number)
            continue
        if len(words) < 3 or words[1] not in ("line", "branch", "all"):
            sys.exit(f"coverage: exclusion {number} needs FILE KIND REASON: {text}")
        heads.append(((words[0], words[1], words[2], number), {}))

    rows = []
    for (file, kind, reason, number), fields in heads:
        if "at" not in fields:
            sys.exit(f"coverage: exclusion {number} ({file}) has no at line")
        count = int(fields.get("lines", "1"))
        source = root / file
        if not source.is_file():
            problems.append(f"exclusion {number}: {file} not found")
            continue
        text = source.read_text(errors="replace").splitlines()
        found = [index for index, line in enumerate(text) if normal(line) == normal(fields["at"])]
        if len(found) != 1:
            problems.append(f"exclusion {number}: {fields['at']!r} is found {len(found)} times in {file}, once wanted")
            continue
        first = found[0] + 1
        last = first + count - 1
        if count < 1 or last > len(text):
            problems.append(f"exclusion {number}: {count} lines from line {first} pass the end of {file}")
            continue
        now = digest(text[first - 1:last])
        if count > 1 and fields.get("digest") != now:
            problems.append(f"exclusion {number}: lines {first}-{last} of {file} read "
                            f"{now}, not the digest {fields.get('digest', 'missing')} of the row")
            continue
        rows.append((file, first, last, kind, reason, number))
    return rows, listed, problems


def excluded(rows, relative, line, kind, used):
    for row in rows:
        file, first, last, which, _, number = row
        if file == relative and first <= line <= last and which in (kind, "all"):
            used.add(number)
            return True
    return False


def declared_points(path):
    """Names group.point of every coverpoint and cross declared in a source."""
    names = []
    group = None
    for line in Path(path).read_text().splitlines():
        text = line.split("//")[0]
        start = re.match(r"\s*covergroup\s+(\w+)", text)
        if start:
            group = start.group(1)
            continue
        if re.match(r"\s*endgroup\b", text):
            group = None
            continue
        point = re.match(r"\s*(\w+)\s*:\s*(coverpoint|cross)\b", text)
        if group and point:
            names.append(f"{group}.{point.group(1)}")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="RTL coverage report")
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    parser.add_argument("--cover-source", action="append", default=[],
                        help="source whose coverpoints and crosses must all be in the data")
    parser.add_argument("--note", action="append", default=[], help="line for the report header")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    root = Path(args.root).resolve()
    points, _ = read_points(args.data)
    rows, listed, problems = read_exclusions(args.exclusions, root)
    used = set()

    # line and branch points of rtl/, per file
    counts = defaultdict(lambda: {"line": [0, 0, 0], "branch": [0, 0, 0]})
    misses = defaultdict(list)
    for key, count in points.items():
        if key[0] not in ("line", "branch"):
            continue
        kind, file, line, _, what = key
        path = Path(file)
        path = path if path.is_absolute() else root / path
        try:
            relative = str(path.resolve().relative_to(root))
        except ValueError:
            continue
        if not relative.startswith("rtl/"):
            continue
        entry = counts[relative][kind]
        if excluded(rows, relative, int(line), kind, used):
            entry[2] += 1
            continue
        entry[1] += 1
        if count > 0:
            entry[0] += 1
        else:
            misses[relative].append(f"{line} {kind}{' ' + what if what and what != 'block' else ''}")

    if not counts:
        sys.exit("coverage: no line or branch point of rtl/ in the data")

    lines = [f"note: {note}" for note in args.note]
    if lines:
        lines.append("")
    lines.append(f"{'file':<40} {'lines':>15} {'branches':>15} {'excluded':>9}")
    total = {"line": [0, 0, 0], "branch": [0, 0, 0]}
    for relative in sorted(counts):
        entry = counts[relative]
        for kind in total:
            for index in range(3):
                total[kind][index] += entry[kind][index]
        line_hit, line_all, line_ex = entry["line"]
        branch_hit, branch_all, branch_ex = entry["branch"]
        lines.append(
            f"{relative:<40} {line_hit:>5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
            f"{branch_hit:>5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}% {line_ex + branch_ex:>5}"
        )
    line_pct = percent(total["line"][0], total["line"][1])
    branch_pct = percent(total["branch"][0], total["branch"][1])
    lines.append(
        f"{'total':<40} {total['line'][0]:>5}/{total['line'][1]:<5} {line_pct:5.1f}% "
        f"{total['branch'][0]:>5}/{total['branch'][1]:<5} {branch_pct:5.1f}% "
        f"{total['line'][2] + total['branch'][2]:>5}"
    )

    # cover points by name
    bins = sorted((key[1], count) for key, count in points.items() if key[0] == "covergroup")
    names = {name for name, _ in bins}
    shortfalls = [name for name, count in bins if count == 0 and name not in listed]
    waived = [name for name, count in bins if count == 0 and name in listed]
    listed_hit = [name for name, count in bins if count > 0 and name in listed]
    listed_unknown = [name for name in listed if name not in names]
    present = {name.rsplit(".", 1)[0] for name, _ in bins}
    missing = [name for source in args.cover_source for name in declared_points(source) if name not in present]
    lines.append("")
    lines.append("cover points")
    for name, count in bins:
        mark = "" if count else ("  listed" if name in listed else "  shortfall")
        lines.append(f"  {name:<60} {count:>10}{mark}")
    if waived:
        lines.append("")
        lines.append("cover points listed as not hit, with their reasons")
        for name in waived:
            lines.append(f"  {name}: {listed[name][0]}")

    # points not reached, for the annotated sources
    lines.append("")
    lines.append("points not reached (file, line, kind)")
    for relative in sorted(misses):
        lines.append(f"  {relative}: " + ", ".join(sorted(misses[relative], key=lambda m: int(m.split()[0]))))

    unused = [row for row in rows if row[5] not in used]
    for row in unused:
        lines.append(f"exclusion {row[5]} ({row[0]} {row[1]}) matches no point")
    lines.extend(problems)

    Path(args.out).write_text("\n".join(lines) + "\n")
    for name in missing:
        lines.append(f"cover point {name} declared but not in the data")

    summary = [line for line in lines if not line.startswith("  ")][: len(counts) + 2 + (len(args.note) + 1 if args.note else 0)]
    print("\n".join(summary))
    print(f"cover points: {len(bins) - len(shortfalls) - len(waived)} of {len(bins)} hit, "
          f"{len(waived)} listed as not hit")
    for name in shortfalls:
        print(f"shortfall: {name}")
    for name in waived:
        print(f"listed: {name}")

    failed = False
    if line_pct < args.line_min:
        print(f"FAIL lines {line_pct:.1f}%, {args.line_min:.0f}% wanted")
        failed = True
    if branch_pct < args.branch_min:
        print(f"FAIL branches {branch_pct:.1f}%, {args.branch_min:.0f}% wanted")
        failed = True
    if not bins:
        print("FAIL no cover point in the data")
        failed = True
    if shortfalls:
        print(f"FAIL {len(shortfalls)} cover points not hit")
        failed = True
    if missing:
        print(f"FAIL {len(missing)} declared cover points not in the data")
        failed = True
    if unused:
        print(f"FAIL {len(unused)} exclusions match no point")
        failed = True
    for problem in problems:
        print(f"FAIL {problem}")
        failed = True
    for name in listed_hit:
        print(f"FAIL cover point {name} is listed as not hit but was hit (exclusion {listed[name][1]})")
        failed = True
    for name in listed_unknown:
        print(f"FAIL listed cover point {name} is not in the data (exclusion {listed[name][1]})")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
