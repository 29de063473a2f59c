#!/usr/bin/env python3
"""Summarise the synthesis and slow-corner timing reports of one flow run."""
import json
import re
import sys
from pathlib import Path

MACRO_MIN_BITS = 4096
WORST_PATHS = 20
PATH_CLASSES = ["register_to_register", "input_to_register", "register_to_output", "input_to_output"]


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def cell_counts(stat):
    # The last cell table of the Yosys statistics is the flattened top
    counts = {}
    for line in stat.splitlines():
        match = re.match(r"^\s+(\d+)\s+(?:[-+.\dE]+\s+)?(\S+_ASAP7_\S+|fake\S+)$", line)
        if match:
            counts[match.group(2)] = int(match.group(1))
    if not counts:
        fail("no cells parsed from the synthesis statistics")
    return counts


def unmapped_arrays(mem_json):
    arrays = []
    for module, body in json.loads(mem_json)["modules"].items():
        for name, cell in body["cells"].items():
            if cell["type"] != "$mem_v2":
                continue
            width = int(cell["parameters"]["WIDTH"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            if width * size > MACRO_MIN_BITS:
                arrays.append(f"{module}/{name} {size}x{width}")
    return arrays


def worst_paths(paths):
    found = []
    start = end = None
    for line in paths.splitlines():
        if line.startswith("Startpoint:"):
            start = line.split()[1]
        elif line.startswith("Endpoint:"):
            end = line.split()[1]
        else:
            match = re.match(r"^\s*(-?[\d.]+)\s+slack \((VIOLATED|MET)\)", line)
            if match:
                if start is None or end is None:
                    fail("slack line without start and end point in the path report")
                found.append((float(match.group(1)), start, end))
                start = end = None
    return found


def main():
    if len(sys.argv) != 3:
        fail("usage: syn_report.py REPORTS_DIR RESULTS_DIR")
    reports = Path(sys.argv[1])
    results = Path(sys.argv[2])

    stat = read(reports / "synth_stat.txt")
    counts = cell_counts(stat)
    timing = read(reports / "pls_sta.rpt")
    paths = worst_paths(read(reports / "pls_sta_paths.rpt"))
    classes = re.findall(r"^class (\w+) (-?\d+|none)\b", read(reports / "pls_sta_classes.rpt"), re.M)
    if len(classes) != len(PATH_CLASSES) or [c[0] for c in classes] != PATH_CLASSES:
        fail("path classes missing from the class report")
    arrays = unmapped_arrays(read(results / "mem.json"))

    wns = re.search(r"^worst slack max (-?[\d.]+)", timing, re.M)
    tns = re.search(r"^tns max (-?[\d.]+)", timing, re.M)
    area = re.search(r"^\s+Chip area for module \S+: ([\d.]+)$", stat, re.M)
    if not (wns and tns):
        fail("worst slack or total negative slack missing from the timing report")
    if not area:
        fail("chip area missing from the synthesis statistics")
    if not paths:
        fail("no paths in the path report")

    macros = {name: n for name, n in counts.items() if name.startswith("fake")}
    flops = sum(n for name, n in counts.items() if re.match(r"^(A?SYNC_)?S?DFF|^SDF|^DHL|^DLL", name))

    total = re.search(r"^\s+(\d+)\s+[-+.\dE]+\s+cells$", stat, re.M)
    if not total or int(total.group(1)) != sum(counts.values()):
        fail("cell total of the synthesis statistics does not match its cell table")
    print(f"cells                {total.group(1)}")
    print(f"flops                {flops}")
    print(f"area um^2            {float(area.group(1)):.0f}")
    for name in sorted(macros):
        print(f"macro {name:<20} {macros[name]}")
    if not macros:
        print("macros               0")
    print(f"worst slack ps       {float(wns.group(1)):.0f}")
    print(f"total neg slack ps   {float(tns.group(1)):.0f}")
    for name, slack in classes:
        print(f"worst {name.replace('_', ' '):<22} {slack}")
    print(f"{'slack':>7}  start -> end")
    for slack, start, end in paths[:WORST_PATHS]:
        print(f"{slack:7.0f}  {start} -> {end}")

    for array in arrays:
        print(f"FAIL array over {MACRO_MIN_BITS} bits left in flops: {array}")
    if arrays:
        sys.exit(1)


if __name__ == "__main__":
    main()
