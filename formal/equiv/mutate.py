#!/usr/bin/env python3
# =============================================================================
# mutate.py : one mutant row as gold and gate file lists
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

# the mutant runner's own table reader and line search
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "dv" / "mutants"))
from mutants import locate, read_table  # noqa: E402


def expand(root, list_file, defines, sources):
    for line in list_file.read_text().splitlines():
        word = re.sub(r"//.*|#.*", "", line).strip()
        if not word:
            continue
        word = word.replace("${THC_ROOT}", str(root))
        if word.startswith("-f "):
            expand(root, Path(word[3:].strip()), defines, sources)
        elif word.startswith("+define+"):
            defines.append(word)
        elif word.startswith("+incdir+"):
            defines.append(word)
        else:
            sources.append(Path(word).resolve())


def main():
    parser = argparse.ArgumentParser(description="write a mutant copy and its file lists")
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--list", default="rtl/thc_full.f")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    root = Path(args.root).resolve()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    rows = {row["id"]: row for row in read_table(Path(args.table))}
    if args.id not in rows:
        sys.exit(f"mutate: no row {args.id}")
    row = rows[args.id]

    original = (root / row["file"]).resolve()
    lines = original.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        sys.exit(f"mutate: the line of {args.id} is gone from {row['file']}")
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"] + "\n"
    mutant = out / original.name
    mutant.write_text("".join(lines))

    options = []
    sources = []
    expand(root, root / args.list, options, sources)
    if original not in sources:
        sys.exit(f"mutate: {row['file']} is not in {args.list}")
    gold = options + [str(source) for source in sources]
    gate = options + [str(mutant.resolve()) if source == original else str(source) for source in sources]
    (out / "gold.f").write_text("\n".join(gold) + "\n")
    (out / "gate.f").write_text("\n".join(gate) + "\n")


if __name__ == "__main__":
    main()
