#!/usr/bin/env python3
"""Merge the coverage data of a test run and report RTL line and branch coverage."""
import argparse
import glob
import os
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0


def load_exclusions(path):
    """Lines excluded from the figures, each with its reason: FILE LINE REASON."""
    excluded = set()
    if not os.path.exists(path):
        return excluded
    for text in open(path):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"FAIL coverage: exclusion without a reason: {text}")
        excluded.add((os.path.basename(parts[0]), int(parts[1])))
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="folder searched for coverage data files (*.dat)")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--exclusions", default="dv/tests/cases/coverage_exclusions.txt")
    parser.add_argument("--known", default="dv/tests/cases/known_failures.txt")
    args = parser.parse_args()

    data = sorted(glob.glob(os.path.join(args.build, "**", "*.dat"), recursive=True))
    if not data:
        print(f"FAIL coverage: no coverage data under {args.build}")
        print("0 passed, 1 failed")
        return 1
    merged = os.path.join(args.build, "merged.info")
    run = subprocess.run(["verilator_coverage", "--write-info", merged, *data],
                         capture_output=True, text=True)
    if run.returncode != 0 or not os.path.exists(merged):
        print(f"FAIL coverage: verilator_coverage failed: {run.stderr.strip()[:200]}")
        print("0 passed, 1 failed")
        return 1

    rtl = {os.path.basename(p) for p in glob.glob(os.path.join(args.rtl, "*.sv"))}
    excluded = load_exclusions(args.exclusions)
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in open(merged):
        text = text.strip()
        if text.startswith("SF:"):
            name = os.path.basename(text[3:])
            source = name if name in rtl else None
        elif source and text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            key = int(number)
            if (source, key) not in excluded:
                lines[source][key] = max(lines[source].get(key, 0), int(hits))
        elif source and text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")[:4]
            if (source, int(number)) not in excluded:
                key = (int(number), block, branch)
                count = 0 if hits == "-" else int(hits)
                branches[source][key] = max(branches[source].get(key, 0), count)

    if not lines:
        print("FAIL coverage: no RTL file in the coverage data")
        print("0 passed, 1 failed")
        return 1

    print(f"{'file':28} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for h in lines[name].values() if h)
        branch_hit = sum(1 for h in branches[name].values() if h)
        totals[0] += line_hit
        totals[1] += len(lines[name])
        totals[2] += branch_hit
        totals[3] += len(branches[name])
        print(f"{name:28} {line_hit:6}/{len(lines[name]):<6} {branch_hit:6}/{len(branches[name]):<6}")
    missing = sorted(rtl - set(lines) - {"pls_pkg.sv"} - {n for n in rtl if n.endswith("_if.sv")})
    for name in missing:
        print(f"{name:28} not in the coverage data")

    known = set()
    if os.path.exists(args.known):
        known = {t.split()[0] for t in open(args.known) if t.strip() and not t.startswith("#")}
    passed = failed = 0
    for label, hit, total in (("coverage_lines", totals[0], totals[1]),
                              ("coverage_branches", totals[2], totals[3])):
        percent = 100.0 * hit / total if total else 0.0
        if percent >= TARGET:
            print(f"PASS {label}: {percent:.1f}% ({hit} of {total}), target {TARGET:.0f}%")
            passed += 1
        else:
            print(f"FAIL {label}: {percent:.1f}% ({hit} of {total}), below the target of {TARGET:.0f}%")
            if label in known:
                print(f"{label} is a known failure")
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
