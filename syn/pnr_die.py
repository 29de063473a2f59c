#!/usr/bin/env python3
import argparse
import math
import re
import sys

PIN_PITCH = 0.048  # M4 and M5 track pitch in um
PIN_TRACKS = 2  # tracks per pin
PIN_SLACK = 1.15  # pin positions lost at the corners and to rounding
CORE_MARGIN = 2.16  # eight rows between the die edge and the core
GRID = 0.27  # row height, both boxes snap to it


def read_stat(path, design):
    with open(path) as stat:
        text = stat.read()
    section = re.search(r"^=== " + re.escape(design) + r" ===$(.*?)(?=^=== |\Z)", text, re.M | re.S)
    port_bits = re.search(r"^\s*(\d+)\s+-?\s*port bits", section.group(1), re.M) if section else None
    area = re.search(r"Chip area for (?:top )?module '\\?" + re.escape(design) + r"':\s*([\d.]+)", text)
    if port_bits is None or area is None:
        sys.exit(f"pnr_die: {path} has no port bits or no chip area for {design}")
    return int(port_bits.group(1)), float(area.group(1))


def snap(value):
    return math.ceil(value / GRID) * GRID


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stat")
    parser.add_argument("design")
    parser.add_argument("--utilization", type=float, default=40.0)
    args = parser.parse_args()

    port_bits, area = read_stat(args.stat, args.design)

    # Square die, large enough for both the cells and the pins
    cell_side = math.sqrt(area / (args.utilization / 100.0)) + 2 * CORE_MARGIN
    # Every pin has a free track beside it, also where the pins set the die.
    # Pins on every track left the router no room to jog at the regulator's
    # clk pin, and overflowed the die's edges of the root-port shim in global
    # routing and of the intake in global placement.
    pin_side = port_bits * PIN_PITCH * PIN_TRACKS * PIN_SLACK / 4.0
    side = snap(max(cell_side, pin_side))
    core_high = side - CORE_MARGIN

    print(f"0 0 {side:.2f} {side:.2f}")
    print(f"{CORE_MARGIN:.2f} {CORE_MARGIN:.2f} {core_high:.2f} {core_high:.2f}")
    print(PIN_TRACKS)
    print(f"{args.design}: {port_bits} port bits, {area:.1f} um2 of cells, "
          f"die {side:.2f} um square, pins every {PIN_TRACKS} track(s)", file=sys.stderr)


if __name__ == "__main__":
    main()
