#!/usr/bin/env python3
import re
import sys

LAUNCH_CELL = "DFFHQNx1_ASAP7_75t_R"
DRIVE_CELL = "BUFx2_ASAP7_75t_R"
DIRECT_INPUTS = ("clk", "rst_n")

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")


def ports_of(netlist, top):
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if line.startswith(f"module {top}("):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = PORT.match(line)
                if match:
                    direction, msb, lsb, name = match.groups()
                    width = abs(int(msb) - int(lsb)) + 1 if msb else 0
                    if name.startswith("\\"):
                        name += " "
                    ports.append((direction, name, width, msb, lsb))
                elif ports and re.match(r"^\s*\S+_ASAP7_|^\s*fake", line):
                    break
    if not ports:
        sys.exit(f"sta_ring: no ports of {top} in {netlist}")
    return ports


def local_name(name, suffix):
    return "\\" + name.strip().lstrip("\\") + suffix + " "


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: sta_ring.py NETLIST TOP")
    netlist, top = sys.argv[1:]
    ports = ports_of(netlist, top)
    outputs = [p for p in ports if p[0] == "output"]

    lines = [f"module {top}_sta(clk, io_clk, rst_n"]
    lines += [f"    , {name}" for _, name, _, _, _ in outputs]
    lines += [");", "  input clk;", "  input io_clk;", "  input rst_n;"]
    for _, name, width, msb, lsb in outputs:
        lines.append(f"  output [{msb}:{lsb}] {name};" if width else f"  output {name};")

    # LAUNCH FLOPS
    connections = []
    for direction, name, width, msb, lsb in ports:
        if direction == "output" or name.strip() in DIRECT_INPUTS:
            connections.append(f"    .{name}({name})")
            continue
        launch = local_name(name, "_launch")
        wire = local_name(name, "_drive")
        for net in (launch, wire):
            lines.append(f"  wire [{msb}:{lsb}] {net};" if width else f"  wire {net};")
        bits = range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1) if width else [None]
        for bit in bits:
            index = "" if bit is None else f"[{bit}]"
            flop = local_name(name, f"_launch_reg{index}")
            buffer = local_name(name, f"_drive_buf{index}")
            lines.append(f"  {LAUNCH_CELL} {flop} (.CLK(io_clk), .D(), .QN({launch}{index}));")
            lines.append(f"  {DRIVE_CELL} {buffer} (.A({launch}{index}), .Y({wire}{index}));")
        connections.append(f"    .{name}({wire})")

    lines.append(f"  {top} u_top (")
    lines.append(",\n".join(connections))
    lines += ["  );", "endmodule"]
    print("\n".join(lines))


if __name__ == "__main__":
    main()
