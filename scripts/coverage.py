#!/usr/bin/env python3
"""Report RTL line and branch coverage and the functional coverage bins of a test run."""
import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0


def reasoned_rows(path, fields, failure):
    """Rows of a commented list file, each FIELDS words and then a reason."""
    if not os.path.exists(path):
        return
    for text in open(path):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, fields)
        if len(parts) < fields + 1:
            sys.exit(f"FAIL {failure}: {text}")
        yield parts


def load_exclusions(path):
    """Lines excluded from the figures, each with its reason: FILE LINE REASON."""
    rows = reasoned_rows(path, 2, "coverage: exclusion without a reason")
    return {(os.path.basename(parts[0]), int(parts[1])) for parts in rows}


def load_known(path):
    if not os.path.exists(path):
        return set()
    return {t.split()[0] for t in open(path) if t.strip() and not t.startswith("#")}


# RTL LINE AND BRANCH COVERAGE
def rtl_coverage(args, known):
    """Returns (passed, failed)."""
    data = sorted(glob.glob(os.path.join(args.build, "**", "*.dat"), recursive=True))
    if not data:
        print(f"FAIL coverage: no coverage data under {args.build}")
        return 0, 1
    merged = os.path.join(args.build, "merged.info")
    run = subprocess.run(["verilator_coverage", "--write-info", merged, *data],
                         capture_output=True, text=True)
    if run.returncode != 0 or not os.path.exists(merged):
        print(f"FAIL coverage: verilator_coverage failed: {run.stderr.strip()[:200]}")
        return 0, 1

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
        return 0, 1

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
    return passed, failed


# FUNCTIONAL COVERAGE
def list_labels(path):
    """Log labels of a test list, named as dv/run_tests.sh names them."""
    labels = []
    for text in open(path):
        parts = text.split()
        if not parts or parts[0].startswith("#"):
            continue
        if len(parts) < 3:
            raise ValueError(f"{path}: line without a socket count and seed: {text.strip()}")
        labels.append(f"{parts[0]}.s{parts[1].replace(':', '_')}.seed{parts[2]}")
    return labels


def read_table(log):
    """Bin hits of one test log and whether the test passed, or an error string."""
    try:
        text = open(log, errors="replace").read()
    except OSError as error:
        return None, None, f"log can't be read ({error.strerror})"
    match = re.search(r"^FCOV_TABLE (\d+)$", text, re.M)
    if not match:
        return None, None, "no bin table"
    table = {}
    for name, hits in re.findall(r"^FCOV (\S+) (\d+)$", text, re.M):
        if name in table:
            return None, None, f"bin {name} printed twice"
        table[name] = int(hits)
    if len(table) != int(match.group(1)):
        return None, None, f"bin table holds {len(table)} bins, announced {match.group(1)}"
    result = os.path.splitext(log)[0] + ".result"
    try:
        verdict = open(result).read()
    except OSError:
        return None, None, "no result file beside the log"
    passed = verdict.startswith("PASS ") and bool(re.search(r"^TEST PASSED", text, re.M))
    return table, passed, None


def failed_known(label, folder, known):
    """A listed known failure whose result file says it failed."""
    try:
        verdict = open(os.path.join(folder, f"{label}.result")).read()
    except OSError:
        return False
    return label in known and verdict.startswith("FAIL ")


def collect(labels, folder, known=frozenset()):
    """Sums the bins of the passing tests and names the tests that hit each bin."""
    hits = defaultdict(int)
    tests = defaultdict(set)
    failing_hits = defaultdict(int)
    bins = None
    problems = []
    for label in labels:
        table, passed, error = read_table(os.path.join(folder, f"{label}.log"))
        # A known failure that a checker stopped before the end prints no table.
        if error == "no bin table" and failed_known(label, folder, known):
            print(f"fcov: {label} is a known failure and printed no bin table")
            continue
        if error:
            problems.append(f"{label}: {error}")
            continue
        if bins is None:
            bins = list(table)
        elif set(table) != set(bins):
            problems.append(f"{label}: bin table differs from the other logs")
            continue
        name, sockets = label.split(".")[:2]
        for bin_name, count in table.items():
            if not count:
                continue
            if passed:
                hits[bin_name] += count
                tests[bin_name].add(f"{name}.{sockets}")
            else:
                failing_hits[bin_name] += count
    return bins, hits, tests, failing_hits, problems


def load_long_bins(path):
    """Bins reachable only by make long, each with its reason: BIN REASON."""
    rows = reasoned_rows(path, 1, "fcov: long-run bin without a reason")
    return {parts[0]: parts[1] for parts in rows}


def write_rst(path, rows):
    """The bin table as a reStructuredText table, with at most six tests named per bin."""
    width = max(len(name) for name, _, _ in rows)
    note_width = 60
    rule = f"{'=' * width} {'=' * 8} {'=' * note_width}"
    out = [rule, f"{'bin':{width}} {'hits':>8} tests", rule]
    for name, count, note in rows:
        tests = note.split(", ")
        if len(tests) > 6:
            note = f"{', '.join(tests[:6])} and {len(tests) - 6} more"
        lines = [""]
        for word in note.split(" "):
            if lines[-1] and len(lines[-1]) + 1 + len(word) > note_width:
                lines.append(word)
            else:
                lines[-1] = f"{lines[-1]} {word}".strip()
        out.append(f"{name:{width}} {count:>8} {lines[0]}".rstrip())
        for more in lines[1:]:
            out.append(f"{'':{width}} {'':8} {more}")
    out.append(rule)
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


def functional_coverage(args, known):
    """Returns (passed, failed, bins left to make long)."""
    labels = list_labels(args.list)
    bins, hits, tests, failing_hits, problems = collect(labels, args.logs, known)
    failed = 0
    for problem in problems:
        print(f"FAIL fcov {problem}")
        failed += 1
    if bins is None:
        print(f"FAIL fcov: no readable bin table in the logs of {args.list} under {args.logs}")
        return 0, failed + 1, 0

    long_bins = load_long_bins(args.long_bins)
    long_hits = long_tests = None
    long_run = False
    if long_bins and os.path.isdir(args.long_logs):
        long_labels = list_labels(args.long_list)
        long_table = collect(long_labels, args.long_logs, known)
        long_run = not long_table[4]
        if long_run:
            long_hits, long_tests = long_table[1], long_table[2]
        else:
            for problem in long_table[4]:
                print(f"make long: {problem}")
    for name in long_bins:
        if name not in bins:
            print(f"FAIL fcov: long-run bin {name} is not in the bin table")
            failed += 1

    print(f"functional coverage of {len(labels)} test logs of {args.list}")
    print(f"{'bin':36} {'hits':>8}  tests")
    unhit = []
    left_to_long = 0
    rows = []
    for name in bins:
        if name in long_bins:
            if long_run:
                note = f"make long: {', '.join(sorted(long_tests[name]))}"
                rows.append((name, str(long_hits[name]), note))
                if not long_hits[name]:
                    unhit.append(name)
            else:
                rows.append((name, "-", f"reachable only by make long, not measured: {long_bins[name]}"))
                left_to_long += 1
            continue
        note = ", ".join(sorted(tests[name]))
        if not hits[name] and failing_hits[name]:
            note = f"hit only by failing tests ({failing_hits[name]})"
        rows.append((name, str(hits[name]), note))
        if not hits[name]:
            unhit.append(name)
    for name, count, note in rows:
        print(f"{name:36} {count:>8}  {note}")
    if args.rst:
        write_rst(args.rst, rows)

    passed = 0
    for name in unhit:
        print(f"FAIL fcov.{name}: never hit in a passing test")
        if f"fcov.{name}" in known:
            print(f"fcov.{name} is a known failure")
        else:
            failed += 1
    if not unhit and not problems:
        print(f"PASS fcov: {len(bins) - left_to_long} of {len(bins)} bins hit")
        passed += 1
    if left_to_long:
        print(f"{left_to_long} bins are reachable only by make long, which has not been run here")
    return passed, failed, left_to_long


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="folder searched for coverage data files (*.dat)")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--exclusions", default="dv/tests/cases/coverage_exclusions.txt")
    parser.add_argument("--known", default="dv/tests/cases/known_failures.txt")
    parser.add_argument("--logs", help="folder of the system test logs, for the functional bins")
    parser.add_argument("--list", default="dv/tests/cases/system.list")
    parser.add_argument("--long-logs", default="build/long")
    parser.add_argument("--long-list", default="dv/tests/cases/long.list")
    parser.add_argument("--long-bins", default="dv/tests/cases/fcov_long.txt")
    parser.add_argument("--no-rtl", action="store_true", help="functional bins only")
    parser.add_argument("--rst", help="also write the bin table to this file as reStructuredText")
    args = parser.parse_args()

    known = load_known(args.known)
    passed = failed = 0
    if not args.no_rtl:
        passed, failed = rtl_coverage(args, known)
    if args.logs:
        more_passed, more_failed, _ = functional_coverage(args, known)
        passed += more_passed
        failed += more_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
