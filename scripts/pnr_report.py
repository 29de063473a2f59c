#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys

COLUMNS = [
    ("unit", "{}"),
    ("setup WNS ps", "{:+.1f}"),
    ("setup TNS ps", "{:.1f}"),
    ("hold WNS ps", "{:+.1f}"),
    ("core um2", "{:.0f}"),
    ("util %", "{:.1f}"),
    ("cells", "{:d}"),
    ("flops", "{:d}"),
    ("macros", "{:d}"),
    ("DRC", "{:d}"),
    ("power mW", "{:.3f}"),
]

SLOW = "WC"
FAST = "BC"


class Missing(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise Missing(f"no {path}")
    with open(path) as handle:
        return handle.read()


def metric(metrics, path, key):
    if key not in metrics:
        raise Missing(f"no {key} in {path}")
    return float(metrics[key])


def read_corners(path):
    text = read_text(path)
    slack = {}
    for found in re.finditer(r"^slack (\S+) (setup|hold) wns (\S+) tns (\S+)$", text, re.M):
        corner, check, wns, tns = found.groups()
        slack[(corner, check)] = (float(wns), float(tns))
    power = {}
    for section in re.split(r"^power ", text, flags=re.M)[1:]:
        corner = section.split()[0]
        total = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", section, re.M)
        if total:
            power[corner] = float(total.group(4))
    for key in [(SLOW, "setup"), (FAST, "hold")]:
        if key not in slack:
            raise Missing(f"no {key[1]} slack at {key[0]} in {path}")
    if SLOW not in power:
        raise Missing(f"no power total at {SLOW} in {path}")
    return slack, power


def read_cell_usage(path):
    text = read_text(path)
    start = text.rfind("Cell type report:")
    if start < 0:
        raise Missing(f"no cell type report in {path}")
    rows = {}
    for line in text[start:].splitlines()[1:]:
        found = re.match(r"\s+([A-Za-z][A-Za-z \-]*?)\s+(\d+)\s+[\d.]+\s*$", line)
        if not found:
            break
        rows[found.group(1)] = int(found.group(2))
    if "Total" not in rows:
        raise Missing(f"no total in the cell type report of {path}")
    return rows


def unit_row(work):
    design = os.path.basename(os.path.normpath(work))
    logs = os.path.join(work, "logs", "asap7", design, "base")
    reports = os.path.join(work, "reports", "asap7", design, "base")

    slack, power = read_corners(os.path.join(reports, "pls_corners.rpt"))

    final_path = os.path.join(logs, "6_report.json")
    final = json.loads(read_text(final_path))
    core_area = metric(final, final_path, "finish__design__core__area")
    utilization = metric(final, final_path, "finish__design__instance__utilization")

    route_path = os.path.join(logs, "5_2_route.json")
    route = json.loads(read_text(route_path))
    drc = int(metric(route, route_path, "detailedroute__route__drc_errors"))

    usage = read_cell_usage(os.path.join(logs, "6_report.log"))
    physical = sum(usage.get(name, 0) for name in ("Fill cell", "Tap cell", "Endcap cell", "Antenna cell"))
    macros = usage.get("Macro", 0)
    if "Sequential cell" not in usage:
        raise Missing(f"no sequential cell count in {logs}/6_report.log")

    return [
        design.removesuffix("_syn"),
        slack[(SLOW, "setup")][0],
        slack[(SLOW, "setup")][1],
        slack[(FAST, "hold")][0],
        core_area,
        utilization * 100.0,
        usage["Total"] - physical - macros,
        usage["Sequential cell"],
        macros,
        drc,
        power[SLOW] * 1000.0,
    ]


def main():
    parser = argparse.ArgumentParser(description="Routed results of units laid out by make pnr")
    parser.add_argument("work", nargs="+", help="flow folder of one unit, named after its design")
    args = parser.parse_args()

    print("| " + " | ".join(name for name, _ in COLUMNS) + " |")
    print("|" + "---|" * len(COLUMNS))
    failed = 0
    for work in args.work:
        try:
            row = unit_row(work)
        except (Missing, ValueError) as error:
            print(f"pnr_report: {work}: {error}", file=sys.stderr)
            failed += 1
            continue
        cells = [form.format(value) for (_, form), value in zip(COLUMNS, row)]
        print("| " + " | ".join(cells) + " |")
    if failed:
        sys.exit(f"pnr_report: {failed} of {len(args.work)} units incomplete")


if __name__ == "__main__":
    main()
