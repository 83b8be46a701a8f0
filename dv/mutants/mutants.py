#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================

import argparse
import fnmatch
import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

AREAS = ["rtl/link", "rtl/txn", "rtl/top"]
BUILD_LIST = "rtl/thc_full.f"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "status"]
HEADING = [
    "# Deliberate test bugs. Each row is applied to a copy of the tree under",
    "# build/mutants/<id>/ and run against its test there, never to the product.",
    "# Drawn by dv/mutants/mutants.py draw. Rows are only added by later draws.",
    "# A row marked equivalent names the make target of its proof.",
]

# -----------------------------------------------------------------------------
# File lists and units
# -----------------------------------------------------------------------------


def list_sources(root, list_file):
    sources = []
    for line in list_file.read_text().splitlines():
        word = re.sub(r"//.*|#.*", "", line).strip()
        if not word or word.startswith(("+", "-")):
            continue
        word = word.replace("${THC_ROOT}", str(root)).replace("$THC_ROOT", str(root))
        sources.append(Path(word).resolve())
    return sources


# Files that form a unit of their own inside a larger list, first prefix wins.
# A file named only by the build list belongs to no unit unless listed here.
UNIT_OF_FILE = [
    ("rtl/txn/thc_route", "thc_route"),
    ("rtl/top/thc_report_hold", "thc_report_hold"),
    ("rtl/txn/thc_out_trk", "thc_out_trk"),
    ("rtl/txn/thc_snp_retry", "thc_snp_retry"),
    ("rtl/txn/thc_unpack", "thc_unpack"),
]


def unit_of(relative, list_unit):
    for prefix, unit in UNIT_OF_FILE:
        if relative.startswith(prefix):
            return unit
    return list_unit


def unit_files(root, areas):
    """Map each RTL file of the areas to its unit."""
    lists = [(list_file, list_file.stem) for area in areas for list_file in sorted((root / area).glob("*.f"))]
    if (root / BUILD_LIST).exists():
        lists.append((root / BUILD_LIST, None))
    owner = {}
    for list_file, list_unit in lists:
        if list_unit and list_unit.endswith("_pkg"):
            continue
        for source in list_sources(root, list_file):
            relative = source.relative_to(root) if source.is_relative_to(root) else None
            if relative is None or not any(str(relative).startswith(a + "/") for a in areas):
                continue
            if source.name.endswith("_pkg.sv") or source.suffix != ".sv":
                continue
            unit = unit_of(str(relative), list_unit)
            if unit:
                owner.setdefault(str(relative), unit)
    return owner


def unit_list(root, unit):
    for area in AREAS:
        candidate = root / area / f"{unit}.f"
        if candidate.exists():
            return candidate
    return None


# units whose bench target is not named after their file list
TEST_OF_UNIT = {
    "thc_fab": "test-outtrk",
    "thc_out_trk": "test-outtrk",
    "thc_report_hold": "test-route",
    "thc_snp_retry": "test-intrk",
    "thc_top": "test-top-quick",
    "thc_unpack": "test-pack",
}


def test_of(unit):
    return TEST_OF_UNIT.get(unit, "test-" + unit.removeprefix("thc_"))


# -----------------------------------------------------------------------------
# Line classes
# -----------------------------------------------------------------------------

SKIP = re.compile(
    r"^\s*(`|\.|\)|\(|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|"
    r"integer\b|parameter\b|localparam\b|typedef\b|import\b|module\b|endmodule\b|"
    r"function\b|endfunction\b|task\b|endtask\b|package\b|endpackage\b|genvar\b|"
    r"for\b|generate\b|endgenerate\b|always\w*\b|initial\b|(unique\s+|priority\s+)?case\w*\b|"
    r"endcase\b|default\s*:\s*;|end\s*$|begin\s*$|end\s*:|return\b|struct\b|enum\b|union\b|\}|"
    r"assert\b|assume\b|cover\b)"
)
PLAIN_DECLARATION = re.compile(r"^\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*,\s*[A-Za-z_]\w*)*\s*;\s*$")
RESET_TEST = re.compile(r"\bif\s*\(\s*!?\s*rst_n?i?\w*\s*\)")
BLOCK_START = re.compile(r"^\s*always(_ff|_comb|_latch)?\b")
CONTROL_WORDS = re.compile(r"\b(if|else|case|state\w*)\b|\?|==|!=")


def strip_comment(text):
    return re.sub(r"//.*$", "", text).rstrip()


def candidate_lines(path):
    """Yield (line number, text, is_control) for lines that a fault can change."""
    depth = 0
    in_block = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = strip_comment(text)
        if BLOCK_START.match(code):
            in_block = True
            depth = 0
        opened = len(re.findall(r"\bbegin\b", code))
        closed = len(re.findall(r"\bend\b", code))
        usable = code.strip() and not SKIP.match(code) and not PLAIN_DECLARATION.match(code)
        if RESET_TEST.search(code):
            usable = False
        if in_block and re.match(r"^\s*end\s+else\b", code):
            usable = True
        if usable and operators_for(code):
            control = (in_block and bool(re.search(r"\b(if|else|case|state\w*)\b", code))) or (
                code.lstrip().startswith("assign") and bool(CONTROL_WORDS.search(code.split("=", 1)[-1]))
            )
            yield number, code.strip(), control
        if in_block:
            depth += opened - closed
            if depth <= 0 and (opened or closed or code.rstrip().endswith(";")):
                in_block = False


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------


def matching_paren(text, start):
    level = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            level += 1
        elif text[index] == ")":
            level -= 1
            if level == 0:
                return index
    return -1


def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(text, open_index)
    if close_index < 0:
        return None
    condition = text[open_index + 1 : close_index]
    return text[: open_index + 1] + "!(" + condition + ")" + text[close_index:]


def swap_equality(text):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", text)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return text[: match.start()] + new + text[match.end() :]


def swap_logic(text):
    match = re.search(r"&&|\|\|", text)
    if not match:
        return None
    new = "||" if match.group(0) == "&&" else "&&"
    return text[: match.start()] + new + text[match.end() :]


def off_by_one(text):
    # first literal outside a bit select
    depth = 0
    for match in re.finditer(r"\[|\]|(\d+)'([sS]?[dDhHbB])([0-9a-fA-F_]+)|(?<![\w'.])(\d+)(?![\w'.])", text):
        token = match.group(0)
        if token == "[":
            depth += 1
            continue
        if token == "]":
            depth -= 1
            continue
        if depth:
            continue
        if match.group(1):
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(2)[-1].lower()]
            value = int(match.group(3).replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
            new = f"{width}'{match.group(2)}{digits}"
        else:
            new = str(int(match.group(4)) + 1)
        return text[: match.start()] + new + text[match.end() :]
    return None


def drop_step(text):
    match = re.search(r"\s*[+-]\s*(\d*'[bdhBDH])?1\b(?!')", text)
    if not match:
        return None
    return text[: match.start()] + text[match.end() :]


def assignment_split(text):
    if re.match(r"^\s*(if|else|end)\b", text):
        return None
    match = re.match(r"^(\s*(assign\s+)?[A-Za-z_][\w.\[\]:+\- ]*?)\s*(<=|=)(?!=)\s*(.+?);\s*$", text)
    if not match:
        return None
    return match.group(1), match.group(3), match.group(4)


ZERO_VALUES = ("'0", "1'b0", "'b0", "0")
ONE_VALUES = ("'1", "1'b1")
ENUM_NAME = re.compile(r"^[A-Z][A-Z0-9_]*$")


def stuck_at(text, value, same_values):
    parts = assignment_split(text)
    if not parts or parts[2] in same_values or ENUM_NAME.match(parts[2]):
        return None
    return f"{parts[0]} {parts[1]} {value};"


def stuck_at_zero(text):
    return stuck_at(text, "'0", ZERO_VALUES)


def stuck_at_one(text):
    return stuck_at(text, "'1", ONE_VALUES)


def swap_select(text):
    if text.count("?") != 1:
        return None
    match = re.search(r"\?\s*([^:;?]+?)\s*:\s*([^:;?]+?)\s*;\s*$", text)
    if not match or match.group(1) == match.group(2):
        return None
    return text[: match.start()] + f"? {match.group(2)} : {match.group(1)};"


def drop_else(text):
    match = re.search(r"\belse\b(?!\s+if\b)", text)
    if not match:
        return None
    return text[: match.end()] + " if (1'b0)" + text[match.end() :]


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_equality": swap_equality,
    "swap_logic": swap_logic,
    "off_by_one": off_by_one,
    "drop_step": drop_step,
    "stuck_at_zero": stuck_at_zero,
    "stuck_at_one": stuck_at_one,
    "drop_else": drop_else,
    "swap_select": swap_select,
}


def operators_for(text):
    return [name for name, operator in OPERATORS.items() if operator(text) not in (None, text)]


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------


def read_notes(path):
    """Comment lines of the table below its fixed heading."""
    if not path.exists():
        return []
    return [line for line in path.read_text().splitlines() if line.startswith("#") and line not in HEADING]


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(path, rows, notes=None):
    notes = read_notes(path) if notes is None else notes
    lines = HEADING + notes + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------


def shuf(items, count):
    if count <= 0 or not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count)], input="\n".join(items) + "\n", capture_output=True, text=True, check=True
    )
    return [line for line in result.stdout.splitlines() if line]


def within(relative, number, regions):
    """True when a line lies in one of the regions, each GLOB or GLOB:FIRST-LAST."""
    if not regions:
        return True
    for region in regions:
        pattern, _, span = region.partition(":")
        if not fnmatch.fnmatch(relative, pattern):
            continue
        if not span:
            return True
        first, _, last = span.partition("-")
        if int(first) <= number <= int(last or first):
            return True
    return False


def draw(args):
    root = Path(args.root).resolve()
    table = Path(args.table)
    rows = read_table(table)
    notes = read_notes(table)
    taken = {(row["file"], row["line"]) for row in rows}

    control, other = [], []
    texts = {}
    for relative, unit in sorted(unit_files(root, args.areas).items()):
        for number, text, is_control in candidate_lines(root / relative):
            if (relative, str(number)) in taken or not within(relative, number, args.within):
                continue
            key = f"{relative}:{number}"
            texts[key] = (text, unit)
            (control if is_control else other).append(key)

    control_count = args.count // 2
    picked = shuf(control, control_count)
    picked += shuf(other, args.count - len(picked))
    if len(picked) < args.count:
        rest = [key for key in control + other if key not in picked]
        picked += shuf(rest, args.count - len(picked))
    if not picked:
        sys.exit("mutants: no line to draw from")

    chooser = random.Random(args.seed)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    first_id = next_id
    for key in picked:
        relative, number = key.rsplit(":", 1)
        text, unit = texts[key]
        operator = chooser.choice(operators_for(text))
        rows.append(
            {
                "id": f"m{next_id:02d}",
                "file": relative,
                "line": number,
                "old": text,
                "new": OPERATORS[operator](text),
                "unit": unit,
                "test": test_of(unit),
                "status": "not run",
            }
        )
        next_id += 1

    # each draw leaves a note of its arguments, so a restricted draw is seen as one
    control_picked = sum(1 for key in picked if key in control)
    drawn = f"m{first_id:02d}" if len(picked) == 1 else f"m{first_id:02d} to m{next_id - 1:02d}"
    note = f"# {drawn}: draw --count {args.count} --seed {args.seed}"
    if args.within:
        note += " --within " + " ".join(args.within)
    note += f", {control_picked} in control logic"
    write_table(table, rows, notes + [note])
    print(f"mutants: {len(picked)} rows added to {table}, {len(rows)} in all, {control_picked} in control logic")


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------


def copy_tree(root, target):
    # Only the tracked files are copied. A simulator compiling in the tree
    # at the same time leaves temporary files there that can vanish during
    # a whole-folder copy and stop it.
    if target.exists():
        shutil.rmtree(target)
    listing = subprocess.run(["git", "-C", str(root), "ls-files", "-z"],
                             capture_output=True, check=True).stdout
    for name in listing.decode().split("\0"):
        source = root / name
        if not name or not (source.exists() or source.is_symlink()):
            continue
        destination = target / name
        destination.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, destination, follow_symlinks=False)


def make(tree, target, timeout, variables=()):
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    # A caller's job server is kept, and nothing else of its flags, so that
    # the rows' simulations take their slots from the caller's pool.
    server = [word for word in os.environ.get("MAKEFLAGS", "").split() if word.startswith("--jobserver-auth=fifo:")]
    if server:
        environment["MAKEFLAGS"] = " ".join(["-j", *server])
    environment["THC_ROOT"] = str(tree)
    command = ["make", "--no-print-directory", "-C", str(tree), target, *variables]
    try:
        result = subprocess.run(command, env=environment, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        return None, output
    return result.returncode, result.stdout + result.stderr


def locate(lines, row):
    """Line index of the row's old text: its own line, else the nearest copy."""
    # A gone line stays gone: another copy of a common text such as
    # "end else begin" must not stand in for it.
    if row["status"] == "line gone":
        return None
    wanted = row["old"]
    number = int(row["line"])
    if number <= len(lines) and strip_comment(lines[number - 1]).strip() == wanted:
        return number - 1
    places = [index for index, line in enumerate(lines) if strip_comment(line).strip() == wanted]
    if not places:
        return None
    return min(places, key=lambda index: abs(index + 1 - number))


# statuses that a run does not overwrite
KEPT = ("waived", "equivalent")


def run(args):
    root = Path(args.root).resolve()
    table = Path(args.table)
    rows = read_table(table)
    if not rows:
        sys.exit(f"mutants: no rows in {table}")
    units = set()
    if Path(args.units).exists():
        for line in Path(args.units).read_text().splitlines():
            word = re.sub(r"#.*", "", line).strip()
            if word:
                units.add(word)
    selected = [row for row in rows if row["unit"] in units and (not args.ids or row["id"] in args.ids)]
    if not selected:
        sys.exit("mutants: no row belongs to a unit in " + args.units)

    work = root / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    variables = [f"TEST_JOBS={args.test_jobs}"]

    # every test must pass on the unchanged tree, or a failure proves nothing,
    # and the tree must build, or a build error says nothing of a row
    base = work / "base"
    copy_tree(root, base)
    code, output = make(base, "compile-full", args.timeout, variables)
    (work / "base.compile.log").write_text(output)
    if code != 0:
        sys.exit(f"mutants: the unchanged tree does not build, see {work}/base.compile.log")
    tests = sorted({row["test"] for row in selected})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda test: make(base, test, args.timeout, variables), tests))
    for test, (code, output) in zip(tests, outcomes):
        (work / f"base.{test}.log").write_text(output)
        if code != 0:
            sys.exit(f"mutants: {test} fails on the unchanged tree, see {work}/base.{test}.log")

    def run_row(row):
        tree = work / row["id"]
        copy_tree(root, tree)
        path = tree / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            status = "line gone"
        else:
            indent = re.match(r"\s*", lines[index]).group(0)
            lines[index] = indent + row["new"] + "\n"
            path.write_text("".join(lines))
            code, output = make(tree, "compile-full", args.timeout, variables)
            (tree / "compile.log").write_text(output)
            if code is None:
                status = "timeout"
            elif code != 0:
                status = "build error"
            else:
                code, output = make(tree, row["test"], args.timeout, variables)
                (tree / "test.log").write_text(output)
                if code is None:
                    status = "timeout"
                else:
                    status = "killed" if code != 0 else "survived"
        # a waived row or one proved equivalent keeps its status
        kept = row["status"].split(":")[0] if row["status"].startswith(KEPT) else ""

        # A survivor marked equivalent counts only if its proof passes again
        # on this tree, so a changed line cannot hide behind an old proof.
        if kept == "equivalent" and status == "survived":
            proof = re.search(r"\bmake\s+([\w-]+)", row["status"])
            code, output = make(base, proof.group(1), args.timeout) if proof else (1, "no make target named\n")
            (work / f"{row['id']}.proof.log").write_text(output)
            if code != 0:
                status = "survived, proof failed"
                kept = ""
        if status in ("killed", "line gone") and not args.keep:
            shutil.rmtree(tree)
        return row, status, kept

    # Rows run side by side, each in its own copy, and report in table order.
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, kept in pool.map(run_row, selected):
            results.append((row, status, kept))
            print(f"{row['id']}  {row['unit']:<18} {row['test']:<16} {status}{f' ({kept})' if kept else ''}", flush=True)
            if args.update and not kept:
                row["status"] = status

    if args.update:
        write_table(table, rows)

    report = work / "results.tsv"
    report.write_text(
        "id\tunit\ttest\tresult\n" + "".join(f"{r['id']}\t{r['unit']}\t{r['test']}\t{s}\n" for r, s, _ in results)
    )
    killed = sum(1 for _, status, _ in results if status == "killed")
    # a row whose line is gone or that does not build leaves the live rows
    gone = sum(1 for _, status, _ in results if status == "line gone")
    unbuilt = sum(1 for _, status, _ in results if status == "build error")
    waived = sum(1 for _, status, kept in results if status == "survived" and kept == "waived")
    equivalent = sum(1 for _, status, kept in results if status == "survived" and kept == "equivalent")
    failed = len(results) - killed - gone - unbuilt - waived - equivalent
    print(
        f"{killed} killed, {equivalent} equivalent, {waived} waived, {gone} line gone, "
        f"{unbuilt} build error, {failed} not killed, of {len(results)}"
    )
    sys.exit(1 if failed else 0)


# -----------------------------------------------------------------------------
# Apply
# -----------------------------------------------------------------------------


def apply(args):
    """Write the mutated copy of each row's file into a folder, for a proof."""
    root = Path(args.root).resolve()
    rows = {row["id"]: row for row in read_table(Path(args.table))}
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name in args.ids:
        if name not in rows:
            sys.exit(f"mutants: no row {name}")
        row = rows[name]
        lines = (root / row["file"]).read_text().splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            sys.exit(f"mutants: {name} line gone from {row['file']}")
        indent = re.match(r"\s*", lines[index]).group(0)
        lines[index] = indent + row["new"] + "\n"
        target = out / Path(row["file"]).name
        target.write_text("".join(lines))
        print(f"mutants: {name} applied at {row['file']}:{index + 1}, copy in {target}")


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="one-line RTL mutants")
    parser.add_argument("--root", default=os.environ.get("THC_ROOT", "."))
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1, help="operator choice")
    draw_parser.add_argument("--areas", nargs="+", default=AREAS)
    draw_parser.add_argument("--within", nargs="+", help="draw only from these GLOB or GLOB:FIRST-LAST regions")
    draw_parser.set_defaults(handler=draw)

    run_parser = commands.add_parser("run")
    run_parser.add_argument("--units", default="dv/mutants/units_in_ci")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=1200, help="seconds per make call")
    run_parser.add_argument("--update", action="store_true", help="write results into the table")
    run_parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    run_parser.add_argument("--jobs", type=int, default=1, help="rows run side by side")
    run_parser.add_argument("--test-jobs", type=int, default=1, help="simulations side by side in one row's test")
    run_parser.set_defaults(handler=run)

    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("--ids", nargs="+", required=True)
    apply_parser.add_argument("--out", required=True, help="folder for the mutated copies")
    apply_parser.set_defaults(handler=apply)

    args = parser.parse_args()
    args.handler(args)


if __name__ == "__main__":
    main()
