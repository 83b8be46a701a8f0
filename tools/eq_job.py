#!/usr/bin/env python3
# =============================================================================
# eq_job.py : equivalence job for the routed netlist
# =============================================================================

# Where the reference holds x (reads past the end of an array, undriven
# bits), golden_x is dont_care, so that the netlist may give any value there.

import argparse
import sys
from pathlib import Path

LOOSE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--findings", type=Path, required=True)
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, required=True)
    parser.add_argument("--top", default="thc_top")
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    kinds = {}
    for line in args.findings.read_text().splitlines():
        words = line.split()
        if words:
            kinds[words[0]] = kinds.get(words[0], 0) + 1
    if "stop" in kinds:
        print("reference refused, see the findings", file=sys.stderr)
        return 1
    loose = sorted(kind for kind in kinds if kind in LOOSE_KINDS)

    libs = ", ".join(f"'{lib}'" for lib in args.libs)
    summary = ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items()))
    print(f"reference findings: {summary or 'none'}", file=sys.stderr)
    print("input_paths:")
    print("  - ['in/ref.v', 'in/ref.v.boxes']")
    print("  - ['in/net.v', 'in/ref.v.boxes']")
    print(f"verilog_design1_top: '{args.top}'")
    print(f"verilog_design2_top: '{args.top}'")
    print(f"liberty_files: [{libs}]")
    print("mode: replace")
    print(f"golden_x: {'dont_care' if loose else 'free'}")
    print("coarse_cells: true")
    print("clock: ['clk_i']")
    print("hints: ['in/stages']")
    print(f"budget_wall_s: {args.wall}")
    print(f"threads: {args.threads}")
    print("report_json: 'report.json'")
    return 0


if __name__ == "__main__":
    sys.exit(main())
