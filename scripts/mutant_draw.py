#!/usr/bin/env python3
"""Draw mutant lines from one unit's RTL with shuf and append them to the table."""
import argparse
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("invert_condition", re.compile(r"\bif \((.*)\) begin"), lambda m: f"if (!({m.group(1)})) begin"),
    ("and_to_or", re.compile(r" && "), lambda m: " || "),
    ("or_to_and", re.compile(r" \|\| "), lambda m: " && "),
    ("eq_to_ne", re.compile(r" == "), lambda m: " != "),
    ("ne_to_eq", re.compile(r" != "), lambda m: " == "),
    ("stuck_bit", re.compile(r"1'b1"), lambda m: "1'b0"),
    ("stuck_bit", re.compile(r"1'b0"), lambda m: "1'b1"),
    ("plus_to_minus", re.compile(r" \+ "), lambda m: " - "),
    ("minus_to_plus", re.compile(r" - "), lambda m: " + "),
    ("drop_not", re.compile(r"!(?=[a-z_(])"), lambda m: ""),
    # An enumeration constant is left alone: '0 does not convert to it
    ("stuck_zero", re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]]+\s*<?=\s*)(?!\s)(?![A-Z][a-z]\w*;)(.+);$"), lambda m: f"{m.group(1)}'0;"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|stop|ack|idle|busy|full|empty|pending|phase)\w*")


def changed_lines(path, commit):
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", path], capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(match.group(1))
        length = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + length))
    return numbers


def candidate_lines(path, allowed=None):
    lines = open(path).read().split("\n")
    out = []
    for number, text in enumerate(lines, 1):
        if allowed is not None and number not in allowed:
            continue
        code = text.split("//")[0].rstrip()
        stripped = code.strip()
        if not stripped or stripped.startswith(("input", "output", "logic", "localparam", "parameter", "typedef", "import", "module", "endmodule", "`")):
            continue
        for name, pattern, make in OPERATORS:
            match = pattern.search(code)
            if match:
                new = code[: match.start()] + make(match) + code[match.end():]
                if new != code:
                    kind = "control" if CONTROL.search(code) else "data"
                    out.append((number, kind, name, code, new))
                break
    return out


def shuf(items, count, seed):
    if count == 0 or not items:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = f"<(yes {seed})"
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"], input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("files", nargs="+", help="RTL files, each optionally PATH:FIRST-LAST")
    parser.add_argument("--seed", default="pls-mutants")
    parser.add_argument("--changed-since", metavar="COMMIT", help="draw only from lines added or changed since COMMIT")
    parser.add_argument("--control", type=int, help="control rows, by default half the count rounded up")
    parser.add_argument("--count-only", action="store_true", help="print the candidate counts and draw nothing")
    args = parser.parse_args()

    candidates = []
    for name in args.files:
        # A file given as PATH:FIRST-LAST is drawn only between those lines
        span = re.fullmatch(r"(.+):(\d+)-(\d+)", name)
        path = span.group(1) if span else name
        allowed = changed_lines(path, args.changed_since) if args.changed_since else None
        if span:
            lines = set(range(int(span.group(2)), int(span.group(3)) + 1))
            allowed = lines if allowed is None else allowed & lines
        candidates += [(path,) + c for c in candidate_lines(path, allowed)]
    control = [c for c in candidates if c[2] == "control"]
    data = [c for c in candidates if c[2] == "data"]
    if args.count_only:
        print(f"{args.unit}\t{len(candidates)} candidates\t{len(control)} control\t{len(data)} data")
        return

    n_control = (args.count + 1) // 2 if args.control is None else args.control
    drawn = shuf(control, n_control, args.seed + "-c") + shuf(data, args.count - n_control, args.seed + "-d")
    if len(drawn) < args.count:
        sys.exit(f"only {len(drawn)} lines drawn for {args.unit}")

    existing = [l for l in open(TABLE).read().split("\n") if l and not l.startswith("#")]
    next_id = max((int(l.split("\t")[0][1:]) for l in existing), default=-1) + 1
    with open(TABLE, "a") as table:
        for path, number, kind, name, old, new in drawn:
            table.write(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t{name}\t{old.strip()}\t{new.strip()}\t{args.test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
