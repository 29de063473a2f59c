#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys

RESET_CYCLES = 5
IDLE_CYCLES = 4
CONTROL = re.compile(r"valid|ready|ack|stop|flush|grant|eligible|deny|irq|done|busy|error|pslverr")
STDCELL = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms/asap7/verilog/stdcell")
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_ports(netlist, design):
    with open(netlist) as handle:
        text = handle.read()
    start = re.search(r"^module\s+" + re.escape(design) + r"\b", text, re.M)
    if not start:
        sys.exit(f"pnr_gate_x: no module {design} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = []
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+ |[A-Za-z_]\w*)\s*;", re.M)
    for found in declaration.finditer(body):
        direction, msb, lsb, name = found.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        ports.append((direction, name.strip(), width))
    if not ports:
        sys.exit(f"pnr_gate_x: no ports parsed from {design} in {netlist}")
    return ports


def escaped(name):
    return name + " " if name.startswith("\\") else name


def is_control(name, width):
    return width == 1 or CONTROL.search(name) is not None


# A wide output is a payload, not control, when a one-bit output qualifies it:
# exec.done by exec.done_valid, events.error_entry by events.error_valid.
def qualifier(label, single_bits):
    stem = label.rsplit("_", 1)[0] if "_" in label.rsplit(".", 1)[-1] else label
    for candidate in (label + "_valid", stem + "_valid"):
        if candidate in single_bits:
            return candidate
    return None


def testbench(design, ports):
    lines = ["`timescale 1ns/10ps", "module pls_gate_x_tb;", "  reg fill;"]
    drives = []
    connections = []
    checks = []
    single_bits = {name.lstrip("\\") for direction, name, width in ports if direction == "output" and width == 1}
    for index, (direction, name, width) in enumerate(ports):
        signal = f"port_{index}"
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if name == "clk":
            lines.append(f"  reg {signal} = 1'b0;")
            lines.append(f"  always #1.5 {signal} = ~{signal};")
            clock = signal
        elif name == "rst_n":
            lines.append(f"  reg {signal} = 1'b1;")
            reset = signal
        elif direction == "input":
            lines.append(f"  reg {vector}{signal};")
            drives.append(f"    {signal} = {{{width}{{fill}}}};")
        else:
            lines.append(f"  wire {vector}{signal};")
            label = name.lstrip("\\")
            valid = qualifier(label, single_bits) if width > 1 else None
            if is_control(name, width) and valid is not None:
                print(f"{design}: {label} is a payload qualified by {valid}, not checked")
            elif is_control(name, width):
                checks.append(f"    if (^{signal} === 1'bx) begin count = count + 1; "
                              f"if (report) $display(\"gate_x: %0s: {label} unknown\", phase); end")
        connections.append(f"      .{escaped(name)}({signal})")
    lines.append("  integer start = 0;")
    lines.append("  integer unknown = 0;")
    lines.append(f"  {design} dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("  task automatic check(input [8*16-1:0] phase, input bit report, inout integer count);")
    lines.append("    begin")
    lines.extend(checks)
    lines.append("    end")
    lines.append("  endtask")
    lines.append("  initial begin")
    lines.append("    if (!$value$plusargs(\"fill=%d\", fill)) $fatal(1, \"no +fill\");")
    lines.extend(drives)
    lines.append("    #0.1 check(\"before reset\", 1'b0, start);")
    lines.append(f"    {reset} = 1'b0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge {clock});")
    lines.append("    #1 check(\"in reset\", 1'b1, unknown);")
    lines.append(f"    {reset} = 1'b1;")
    lines.append(f"    repeat ({IDLE_CYCLES}) @(posedge {clock});")
    lines.append("    #1 check(\"after reset\", 1'b1, unknown);")
    lines.append(f"    $display(\"gate_x: {len(checks)} control outputs checked, %0d unknown before reset, "
                 f"%0d unknown after\", start, unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", len(checks)


def run_unit(work, build):
    design = os.path.basename(os.path.normpath(work))
    netlist = os.path.join(work, "results", "asap7", design, "base", "6_final.v")
    if not os.path.isfile(netlist):
        print(f"pnr_gate_x: {design}: no routed netlist {netlist}")
        return False
    ports = read_ports(netlist, design)
    names = {name for _, name, _ in ports}
    if "clk" not in names or "rst_n" not in names:
        print(f"pnr_gate_x: {design}: no clk or rst_n port")
        return False

    folder = os.path.join(build, design)
    os.makedirs(folder, exist_ok=True)
    source, count = testbench(design, ports)
    bench = os.path.join(folder, "pls_gate_x_tb.v")
    with open(bench, "w") as handle:
        handle.write(source)

    cells = sorted(glob.glob(os.path.join(STDCELL, "*RVT*.v"))) + [os.path.join(STDCELL, "empty.v")]
    models = sorted(glob.glob(os.path.join(ROOT, "syn", "models", "*.sv")))
    image = os.path.join(folder, "sim.vvp")
    compile_run = subprocess.run(["iverilog", "-g2012", "-o", image, "-s", "pls_gate_x_tb", bench, netlist]
                                 + cells + models, capture_output=True, text=True)
    if compile_run.returncode != 0:
        print(f"pnr_gate_x: {design}: iverilog failed\n{compile_run.stderr[-2000:]}")
        return False
    # Idle inputs at 0 can mask an unknown state behind an AND, so every input
    # is also held at 1.
    passed = True
    for fill in (0, 1):
        sim = subprocess.run(["vvp", "-n", image, f"+fill={fill}"], capture_output=True, text=True)
        summary = re.search(r"gate_x: (\d+) control outputs checked, (\d+) unknown before reset, "
                            r"(\d+) unknown after", sim.stdout)
        if sim.returncode != 0 or not summary or int(summary.group(1)) != count:
            print(f"pnr_gate_x: {design}: simulation with inputs at {fill} did not finish\n"
                  f"{sim.stdout[-2000:]}{sim.stderr[-2000:]}")
            return False
        for line in sim.stdout.splitlines():
            if line.startswith("gate_x:") and line.endswith(" unknown") and ": " in line[8:]:
                print(f"{design}: inputs at {fill}: {line[len('gate_x: '):]}")
        start, unknown = int(summary.group(2)), int(summary.group(3))
        print(f"{design}: inputs at {fill}: {count} control outputs, {start} unknown before reset, "
              f"{unknown} unknown in or after reset")
        passed = passed and count > 0 and unknown == 0
    return passed


def main():
    parser = argparse.ArgumentParser(description="Control outputs of routed units after reset from X")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "gate_x"))
    parser.add_argument("work", nargs="+", help="flow folder of one unit, named after its design")
    args = parser.parse_args()

    failed = [work for work in args.work if not run_unit(work, args.build)]
    if failed:
        sys.exit(f"pnr_gate_x: {len(failed)} of {len(args.work)} units failed")


if __name__ == "__main__":
    main()
