#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import json
import os
import re
import subprocess
import sys

RESET_CYCLES = 5
IDLE_CYCLES = 4
# Twice the simulation's cycles after reset. Past 8 cycles the messenger's
# proofs take many times longer per cycle (about 3 minutes per output at 8).
PROOF_CYCLES = 8
PROOF_TIMEOUT = 3600
CONTROL = re.compile(r"valid|ready|ack|stop|flush|grant|eligible|deny|irq|done|busy|error|pslverr")
PLATFORM = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms/asap7")
STDCELL = os.path.join(PLATFORM, "verilog/stdcell")
LIBERTY = os.path.join(PLATFORM, "lib/NLDM")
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
    checked = []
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
                checked.append(label)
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
    lines.append(f"    $display(\"gate_x: {len(checked)} control outputs checked, %0d unknown before reset, "
                 f"%0d unknown after\", start, unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", checked


def connect(ports, rst_n):
    inputs = []
    connections = []
    for index, (direction, name, width) in enumerate(ports):
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "output":
            connections.append((index, name, None))
        elif name == "rst_n":
            connections.append((index, name, rst_n))
        else:
            signal = "clk" if name == "clk" else f"port_{index}"
            inputs.append(f"    input {vector}{signal}")
            connections.append((index, name, signal))
    return inputs, connections


def instance(design, name, connections, prefix):
    pins = [f"      .{escaped(port)}({signal if signal is not None else f'{prefix}_{index}'})"
            for index, port, signal in connections]
    return [f"  {design} {name} ("] + [",\n".join(pins)] + ["  );"]


# One copy of the unit held in reset, with every flop output a port
def reset_bench(design, ports):
    inputs, connections = connect(ports, "1'b0")
    lines = ["module pls_gate_reset ("] + [",\n".join(inputs)] + [");"]
    lines += instance(design, "unit", [(index, port, signal if signal is not None else "")
                                       for index, port, signal in connections], "unused")
    return "\n".join(lines) + "\nendmodule\n"


# Two copies of the unit share every input and start from their own free
# states. From the reset state, rst_n is free in the first cycle only, which
# is the cycle the simulation samples in reset. From the power-up state, reset
# is held for the simulation's reset cycles first.
def miter(design, ports, labels, settled):
    inputs, connections = connect(ports, "rst_n")
    outputs = [f"    output differ_{number}" for number in range(len(labels))]
    lines = ["module pls_gate_miter ("] + [",\n".join(inputs + ["    input release"] + outputs)] + [");"]
    if settled:
        lines.append("  reg first = 1'b1;")
        lines.append("  always @(posedge clk) first <= 1'b0;")
        lines.append("  wire rst_n = first ? release : 1'b1;")
        lines.append("  wire compare = 1'b1;")
    else:
        lines.append("  reg [7:0] cycle = 8'd0;")
        lines.append("  always @(posedge clk) if (cycle != 8'd255) cycle <= cycle + 8'd1;")
        lines.append(f"  wire rst_n = cycle < 8'd{RESET_CYCLES} ? 1'b0 : "
                     f"cycle == 8'd{RESET_CYCLES} ? release : 1'b1;")
        lines.append(f"  wire compare = cycle >= 8'd{RESET_CYCLES};")
    for index, (direction, name, width) in enumerate(ports):
        if direction == "output":
            vector = f"[{width - 1}:0] " if width > 1 else ""
            lines.append(f"  wire {vector}gold_{index}, copy_{index};")
    lines += instance(design, "gold", connections, "gold")
    lines += instance(design, "copy", connections, "copy")
    for index, (direction, name, width) in enumerate(ports):
        if direction == "output" and name.lstrip("\\") in labels:
            number = labels.index(name.lstrip("\\"))
            lines.append(f"  assign differ_{number} = compare && gold_{index} != copy_{index};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def pattern(name):
    return re.sub(r"([\[\]*?\\])", r"\\\1", name)


def read_design(netlist, top):
    script = [f"read_liberty -ignore_miss_func {path}"
              for path in sorted(glob.glob(os.path.join(LIBERTY, "*_RVT_TT_nldm_*.lib*")))]
    script.append(f"read_verilog {os.path.join(STDCELL, 'empty.v')}")
    script.append(f"read_verilog {netlist}")
    script += [f"read_verilog -sv {path}" for path in sorted(glob.glob(os.path.join(ROOT, "syn", "models", "*.sv")))]
    script.append(f"read_verilog {top}.v")
    script.append(f"hierarchy -check -top {top}")
    script.append("proc")
    script.append("flatten")
    return script


# No opt_merge: it would fold a flop of one copy into its twin where both
# load the same input, and so tie their initial values. Macro arrays become
# flops without an initial value, free in each copy.
def to_aig(script):
    script.append("memory -nomap")
    script.append("memory_map")
    script.append("techmap")
    script.append("aigmap")
    script.append("opt_clean")
    # The macro models' write logic leaves x bits, which become free inputs
    script.append("setundef -anyseq")
    script.append("select -assert-none t:* t:$_AND_ %d t:$_NOT_ %d t:$_DFF_P_ %d t:$anyseq %d t:$scopeinfo %d")
    return script


def run_tool(command, folder, log):
    try:
        run = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except FileNotFoundError:
        return f"{command[0]} is not on PATH"
    except subprocess.TimeoutExpired:
        return f"{command[0]} timed out after {PROOF_TIMEOUT} s"
    with open(os.path.join(folder, log), "w") as handle:
        handle.write(run.stdout + run.stderr)
    return None if run.returncode == 0 else f"{command[0]} exited with {run.returncode}, see {log}"


# Flops whose value after the reset cycles is the same for every initial state
# and every input, found by SAT sweeping of the unrolled reset cycles.
def reset_constants(design, netlist, ports, folder):
    with open(os.path.join(folder, "pls_gate_reset.v"), "w") as handle:
        handle.write(reset_bench(design, ports))
    script = read_design(netlist, "pls_gate_reset")
    script.append("expose t:$_DFF_P_ %x:+[Q] t:* %d")
    script = to_aig(script)
    script.append("write_aiger -zinit -map reset.map reset.aig")
    with open(os.path.join(folder, "pls_gate_reset.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    error = run_tool(["yosys", "-q", "-l", "pls_gate_reset.log", "pls_gate_reset.ys"], folder, "pls_gate_reset.out")
    if error:
        return None, error
    error = run_tool(["yosys-abc", "-c", f"read_aiger reset.aig; frames -F {RESET_CYCLES + 1} -i; strash; fraig; "
                      "write_aiger reset_frames.aig"], folder, "reset_frames.log")
    if error:
        return None, error

    names = []
    with open(os.path.join(folder, "reset.map")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "output":
                names.append(fields[3])
    with open(os.path.join(folder, "reset_frames.aig"), "rb") as handle:
        data = handle.read()
    header, _, body = data.partition(b"\n")
    latches, outputs = int(header.split()[3]), int(header.split()[4])
    literals = [int(line) for line in body.split(b"\n")[latches:latches + outputs]]
    if latches != 0 or outputs != len(names) * (RESET_CYCLES + 1):
        return None, "the unrolled reset cycles do not match the flop list"
    constants = {}
    for name, literal in zip(names, literals[RESET_CYCLES * len(names):]):
        if literal < 2 and name.startswith("unit.") and name.endswith(".IQ"):
            constants[name[len("unit."):-len(".IQ")]] = literal
    return constants, None


def flop_nets(netlist):
    with open(netlist) as handle:
        text = handle.read()
    flop = re.compile(r"^\s*DFF\w+\s+(\\\S+ |\S+)\s*\((.*?)\);", re.M | re.S)
    nets = {}
    for found in flop.finditer(text):
        output = re.search(r"\.Q\(\s*(\\\S+ |[^()\s]+)\s*\)", found.group(2))
        if output:
            nets[found.group(1).strip().lstrip("\\")] = output.group(1).strip().lstrip("\\")
    return nets


# Initial state bits on which the two copies differ in a counterexample. A
# flop is named after the net on its output, because most flop instances of
# a routed netlist are numbered.
def differing_state(witness, nets):
    with open(witness) as handle:
        trace = json.load(handle)
    bits = trace["steps"][0]["bits"][::-1]
    values = {}
    position = 0
    for signal in trace["signals"]:
        path = [part.lstrip("\\") for part in signal["path"]]
        for bit in range(signal["width"]):
            if signal.get("init_only") and path[0] in ("gold", "copy"):
                values[(path[0], tuple(path[1:]), signal["offset"] + bit)] = bits[position]
            position += 1
    differ = []
    for (copy, path, bit), value in sorted(values.items()):
        other = values.get(("copy", path, bit))
        if copy != "gold" or other is None or other == value:
            continue
        if len(path) == 2 and path[1] == "IQ" and path[0] in nets:
            differ.append(f"{nets[path[0]]} ({value} and {other})")
        else:
            differ.append(f"{'.'.join(path)}[{bit}] ({value} and {other})")
    return differ


def bmc(folder, stem, frames):
    error = run_tool(["yosys-abc", "-c", f"read_aiger {stem}.aig; bmc3 -F {frames} -T {PROOF_TIMEOUT}; "
                      f"write_cex -a {stem}.aiw"], folder, f"{stem}.log")
    if error:
        return f"failed, {error}", None
    with open(os.path.join(folder, f"{stem}.log")) as handle:
        log = handle.read()
    asserted = re.search(r"Output \d+ of miter .* was asserted in frame (\d+)", log)
    if asserted:
        return "failed", int(asserted.group(1))
    finished = re.search(r"No output asserted in (\d+) frames", log)
    if finished and int(finished.group(1)) >= frames and "timeout" not in log.lower():
        return "known", None
    return "failed, the proof did not finish", None


def build_miters(design, netlist, ports, labels, folder, settled, constants):
    top = "pls_gate_miter"
    stem = "settled" if settled else "powerup"
    with open(os.path.join(folder, f"{top}.v"), "w") as handle:
        handle.write(miter(design, ports, labels, settled))
    script = read_design(netlist, top)
    for instance_name, value in sorted(constants.items()):
        script.append(f"setattr -set init 1'{value} w:gold.{pattern(instance_name)}.IQ "
                      f"w:copy.{pattern(instance_name)}.IQ")
    if constants:
        script.append(f"select -assert-count {2 * len(constants)} a:init w:first w:cycle %d %d")
    script = to_aig(script)
    script.append("design -save miter")
    for number in range(len(labels)):
        script.append("design -load miter")
        script.append(f"delete -output w:differ_* w:differ_{number} %d")
        script.append("opt_clean")
        script.append(f"write_aiger -zinit -ywmap {stem}_{number}.ywa {stem}_{number}.aig")
    with open(os.path.join(folder, f"{stem}.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    return run_tool(["yosys", "-q", "-l", f"{stem}.log", f"{stem}.ys"], folder, f"{stem}.out")


# The copies are compared from the reset state, in which every flop that the
# reset cycles settle holds its constant in both copies and every other flop
# is free. That state set contains every state the reset cycles can reach, so
# a pass there holds from power-up. A difference found there is checked again
# from power-up, where a counterexample is a real one.
def prove(design, netlist, ports, labels, folder):
    for stale in glob.glob(os.path.join(folder, "settled_*")) + glob.glob(os.path.join(folder, "powerup_*")):
        os.remove(stale)
    constants, error = reset_constants(design, netlist, ports, folder)
    if error:
        return {label: f"failed, {error}" for label in labels}
    print(f"{design}: {len(constants)} flops hold a constant after {RESET_CYCLES} reset cycles")
    error = build_miters(design, netlist, ports, labels, folder, True, constants)
    if error:
        return {label: f"failed, {error}" for label in labels}
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        settled = list(pool.map(lambda number: bmc(folder, f"settled_{number}", PROOF_CYCLES + 1),
                                range(len(labels))))
    outcome = {label: "known after reset by proof" for label, (result, _) in zip(labels, settled)
               if result == "known"}
    recheck = [label for label in labels if label not in outcome]
    if not recheck:
        return outcome

    error = build_miters(design, netlist, ports, recheck, folder, False, {})
    if error:
        outcome.update({label: f"failed, {error}" for label in recheck})
        return outcome
    frames = RESET_CYCLES + 1 + PROOF_CYCLES
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        powerup = list(pool.map(lambda number: bmc(folder, f"powerup_{number}", frames), range(len(recheck))))
    nets = flop_nets(netlist)
    for number, (label, (result, frame)) in enumerate(zip(recheck, powerup)):
        stem = os.path.join(folder, f"powerup_{number}")
        if result == "known":
            outcome[label] = "known after reset by proof"
        elif frame is None:
            outcome[label] = result
        else:
            witness = subprocess.run(["yosys-witness", "aiw2yw", stem + ".aiw", stem + ".ywa", stem + ".yw"],
                                     capture_output=True, text=True)
            bits = differing_state(stem + ".yw", nets) if witness.returncode == 0 else []
            outcome[label] = (f"failed, the copies differ in cycle {frame - RESET_CYCLES} after reset, "
                              "initial state differs in " + (", ".join(bits) if bits else "no named flop")
                              + f" (powerup_{number}.yw)")
    return outcome


def run_unit(work, build, prove_all):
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
    source, checked = testbench(design, ports)
    count = len(checked)
    if count == 0:
        print(f"pnr_gate_x: {design}: no control output to check")
        return False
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
    unknown_labels = set()
    for fill in (0, 1):
        sim = subprocess.run(["vvp", "-n", image, f"+fill={fill}"], capture_output=True, text=True)
        summary = re.search(r"gate_x: (\d+) control outputs checked, (\d+) unknown before reset, "
                            r"(\d+) unknown after", sim.stdout)
        if sim.returncode != 0 or not summary or int(summary.group(1)) != count:
            print(f"pnr_gate_x: {design}: simulation with inputs at {fill} did not finish\n"
                  f"{sim.stdout[-2000:]}{sim.stderr[-2000:]}")
            return False
        for line in sim.stdout.splitlines():
            report = re.match(r"gate_x: (in reset|after reset): (\S+) unknown$", line)
            if report:
                print(f"{design}: inputs at {fill}: {line[len('gate_x: '):]}")
                unknown_labels.add(report.group(2))
        start, unknown = int(summary.group(2)), int(summary.group(3))
        print(f"{design}: inputs at {fill}: {count} control outputs, {start} unknown before reset, "
              f"{unknown} unknown in or after reset")
        if unknown > 0 and not unknown_labels:
            print(f"pnr_gate_x: {design}: unknown outputs not named in the simulation log")
            return False
    if not unknown_labels and not prove_all:
        return True

    labels = checked if prove_all else [label for label in checked if label in unknown_labels]
    print(f"{design}: proving {len(labels)} outputs independent of the initial state, reset for "
          f"{RESET_CYCLES} cycles and {PROOF_CYCLES} cycles after it")
    outcome = prove(design, netlist, ports, labels, folder)
    passed = True
    proved = 0
    for label in checked:
        result = outcome.get(label, "failed, no proof result") if label in labels else ""
        if label in unknown_labels:
            proved += result.startswith("known")
            if result.startswith("known"):
                result += f" ({PROOF_CYCLES} cycles after reset)"
        else:
            result = "known in simulation" + (f", {result}" if result else "")
        print(f"{design}: {label}: {result}")
        passed = passed and "failed" not in result
    print(f"{design}: {count} control outputs, {count - len(unknown_labels)} known in simulation, "
          f"{proved} known by proof, {sum('failed' in outcome.get(label, '') for label in labels)} failed")
    return passed


def main():
    parser = argparse.ArgumentParser(description="Control outputs of routed units after reset from X")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "gate_x"))
    parser.add_argument("--prove-all", action="store_true",
                        help="also prove the outputs that simulation finds known")
    parser.add_argument("work", nargs="+", help="flow folder of one unit, named after its design")
    args = parser.parse_args()

    failed = [work for work in args.work if not run_unit(work, args.build, args.prove_all)]
    if failed:
        sys.exit(f"pnr_gate_x: {len(failed)} of {len(args.work)} units failed")


if __name__ == "__main__":
    main()
