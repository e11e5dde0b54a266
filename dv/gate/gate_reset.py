#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gate_reset.py
# Reset X-check testbench and result scan
# ----------------------------------------------------------------------------

import argparse
import os
import re
import sys
from collections import defaultdict

KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "parameter",
            "localparam", "always", "initial", "specify", "endspecify", "supply0", "supply1"}
MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_$][\w$]*)\s*\(")
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_$][\w$]*)\s*;")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_$][\w$]*)\s+(\\\S+|[A-Za-z_$][\w$]*)\s*\(")
STATE_FLOP = re.compile(r"^DFFASRHQN")
TIE_CELL = re.compile(r"^TIE(HI|LO)")
PIN = re.compile(r"\.(RESETN|SETN|H|L)\(\s*(.*?)\s*\)")
CONSTANT = re.compile(r"^1'[bh][01]$")
CONTROL = re.compile(r"(_valid_o|_ready_o|_credit_o|_irq_error_o|_disp_lq_o|_disp_sq_o)$")

CLOCK = "clk_i"
RESET = "rst_ni"
RESET_CYCLES = 4
CHECK_CYCLES = 16
REPORT_LIMIT = 20


def fail(message):
    print(f"FAIL gate-reset: {message}")
    sys.exit(1)


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------


# A flop is control state when its reset or set pin is driven by the reset
# port. Yosys maps every other flop to the same cell with both pins tied off,
# to a literal or to the output of a tie cell. A pin driven by any other net,
# such as a buffered reset, fails the run, because the flop would otherwise
# drop out of the check unnoticed.
def read_netlist(path):
    ports = defaultdict(list)
    instances = defaultdict(list)
    spans = {}
    ties = defaultdict(set)
    untied = []
    current = None
    cell = None
    pins = {}
    try:
        handle = open(path)
    except OSError as error:
        fail(f"cannot read {path} ({error.strerror})")
    with handle:
        for number, line in enumerate(handle):
            match = MODULE.match(line)
            if match:
                current = match.group(1)
                spans[current] = [number, number]
                continue
            if current is None:
                continue
            if line.startswith("endmodule"):
                spans[current][1] = number
                current = None
                continue
            if cell is not None:
                pins.update(PIN.findall(line))
                if line.strip().startswith(");"):
                    if TIE_CELL.match(cell[0]):
                        ties[current].update(pins[pin] for pin in ("H", "L") if pin in pins)
                    elif RESET in (pins.get("RESETN"), pins.get("SETN")):
                        instances[current].append(cell)
                    else:
                        untied.append((current, cell[1], pins.get("RESETN"), pins.get("SETN")))
                    cell = None
                continue
            match = PORT.match(line)
            if match:
                width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
                ports[current].append((match.group(1), match.group(4), width))
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                if STATE_FLOP.match(match.group(1)) or TIE_CELL.match(match.group(1)):
                    cell = (match.group(1), match.group(2))
                    pins = {}
                else:
                    instances[current].append((match.group(1), match.group(2)))

    # Flops without the reset port must have both pins tied
    loose = [(module, name, reset_net, set_net) for module, name, reset_net, set_net in untied
             if not all(net is not None and (CONSTANT.match(net) or net in ties[module])
                        for net in (reset_net, set_net))]
    for module, name, reset_net, set_net in loose[:REPORT_LIMIT]:
        print(f"{module.strip()} {name.strip()}: RESETN {reset_net}, SETN {set_net}")
    if loose:
        fail(f"{len(loose)} asynchronous-reset flops have a reset or set pin on neither {RESET} "
             f"nor a constant")
    return ports, instances, spans


def reference(path, name):
    # An escaped identifier ends at whitespace
    return f"{path}.{name} " if name.startswith("\\") else f"{path}.{name}"


def walk(module, path, instances, modules, flops, units):
    for kind, name in instances[module]:
        if kind in modules:
            units.append((kind, reference(path, name)))
            walk(kind, reference(path, name), instances, modules, flops, units)
        elif STATE_FLOP.match(kind):
            flops.append(reference(path, name) + ".QN")


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------


def write_bench(path, top, top_ports, flops, units, unit_ports):
    inputs = [(name, width) for direction, name, width in top_ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in top_ports if direction == "output"]
    names = {name for name, _ in inputs}
    if CLOCK not in names or RESET not in names:
        fail(f"{top} has no {CLOCK} or {RESET} input")

    out = []
    out.append("`timescale 1ns / 1ps")
    out.append("module lgh_gate_reset_tb;")
    out.append("")
    for name, width in inputs + outputs:
        out.append(f"  wire [{width - 1}:0] {name}_w;" if (name, width) in outputs else
                   f"  reg  [{width - 1}:0] {name}_r;")
    out.append("  integer state_x = 0;")
    out.append("  integer control_x = 0;")
    out.append("  integer payload_x = 0;")
    out.append("  integer unit_x = 0;")
    out.append("  integer reset_state_x = 0;")
    out.append("  integer reset_control_x = 0;")
    out.append("")
    out.append("  // Design under test")
    out.append(f"  {top} dut (")
    connections = [f"      .{name}({name}_r)" for name, _ in inputs]
    connections += [f"      .{name}({name}_w)" for name, _ in outputs]
    out.append(",\n".join(connections))
    out.append("  );")
    out.append("")
    out.append("  always #1 clk_i_r = ~clk_i_r;")
    out.append("")

    # State flops
    out.append("  task check_state(input integer cycle);")
    out.append("    begin")
    for flop in flops:
        label = flop.replace("\\", "").replace(" ", "")
        out.append(f"      if ({flop} !== 1'b0 && {flop} !== 1'b1) begin")
        out.append("        state_x = state_x + 1;")
        out.append(f"        if (state_x <= {REPORT_LIMIT}) $display(\"X state flop cycle %0d %s\", cycle, "
                   f"\"{label}\");")
        out.append("      end")
    out.append("    end")
    out.append("  endtask")
    out.append("")

    # Outputs, with a payload allowed to be X while its valid is low
    out.append("  task check_outputs(input integer cycle);")
    out.append("    begin")
    valids = {name for name, _ in outputs if name.endswith("_valid_o")}
    for name, width in outputs:
        signal = f"{name}_w"
        valid = name[:-2] + "_valid_o"
        if CONTROL.search(name) or width == 1:
            out.append(f"      if (^{signal} === 1'bx) begin")
            out.append("        control_x = control_x + 1;")
            out.append(f"        if (control_x <= {REPORT_LIMIT}) $display(\"X control output cycle %0d "
                       f"{name} %b\", cycle, {signal});")
            out.append("      end")
        elif valid in valids:
            out.append(f"      if (^{signal} === 1'bx && {valid}_w !== '0) begin")
            out.append("        control_x = control_x + 1;")
            out.append(f"        if (control_x <= {REPORT_LIMIT}) $display(\"X payload with valid set "
                       f"cycle %0d {name}\", cycle);")
            out.append("      end")
        else:
            out.append(f"      if (^{signal} === 1'bx) begin")
            out.append("        payload_x = payload_x + 1;")
            out.append(f"        if (payload_x <= {REPORT_LIMIT}) $display(\"X output without valid "
                       f"cycle %0d {name}\", cycle);")
            out.append("      end")

    # Control outputs of every unit inside the block
    for kind, instance in units:
        for direction, name, width in unit_ports[kind]:
            if direction != "output" or not (width == 1 or CONTROL.search(name)):
                continue
            signal = reference(instance, name)
            label = (instance + "." + name).replace("\\", "").replace(" ", "")
            out.append(f"      if (^{signal} === 1'bx) begin")
            out.append("        unit_x = unit_x + 1;")
            out.append(f"        if (unit_x <= {REPORT_LIMIT}) $display(\"X unit control output cycle %0d "
                       f"%s\", cycle, \"{label}\");")
            out.append("      end")
    out.append("    end")
    out.append("  endtask")
    out.append("")

    # Reset from X, then idle inputs
    out.append("  integer cycle;")
    out.append("  initial begin")
    for name, width in inputs:
        out.append(f"    {name}_r = {width}'d0;")
    out.append(f"    repeat ({RESET_CYCLES}) @(posedge clk_i_r);")
    out.append("    @(negedge clk_i_r);")
    out.append("")
    out.append("    // Cycle 0 while the reset is still held")
    out.append("    check_state(0);")
    out.append("    check_outputs(0);")
    out.append("    reset_state_x   = state_x;")
    out.append("    reset_control_x = control_x;")
    out.append("    state_x         = 0;")
    out.append("    control_x       = 0;")
    out.append(f"    {RESET}_r = 1'b1;")
    out.append("")
    out.append(f"    for (cycle = 1; cycle <= {CHECK_CYCLES}; cycle = cycle + 1) begin")
    out.append("      @(negedge clk_i_r);")
    out.append("      check_state(cycle);")
    out.append("      check_outputs(cycle);")
    out.append("    end")
    out.append(f"    $display(\"RESULT flops {len(flops)} units {len(units)} reset_state_x %0d "
               f"reset_control_x %0d state_x %0d control_x %0d unit_x %0d payload_x %0d\", "
               f"reset_state_x, reset_control_x, state_x, control_x, unit_x, payload_x);")
    out.append("    $finish;")
    out.append("  end")
    out.append("")
    out.append("endmodule")

    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def used_modules(top, instances, modules):
    found = [top]
    for kind, _ in instances[top]:
        if kind in modules and kind not in found:
            found += [name for name in used_modules(kind, instances, modules) if name not in found]
    return found


def write_unit(directory, top, ports, instances, spans, lines):
    os.makedirs(directory, exist_ok=True)
    modules = set(ports)
    flops, units = [], []
    walk(top, "dut", instances, modules, flops, units)
    if not flops:
        fail(f"{top} holds no asynchronous-reset flop")
    write_bench(os.path.join(directory, "bench.v"), top, ports[top], flops, units, ports)
    if lines is not None:
        with open(os.path.join(directory, "netlist.v"), "w") as handle:
            for name in used_modules(top, instances, modules):
                first, last = spans[name]
                handle.writelines(lines[first:last + 1])
    print(f"gate-reset bench {top.strip()}: {len(flops)} state flops, {len(units)} unit instances")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--output", required=True, help="directory of the bench, or of one per unit")
    parser.add_argument("--split", action="store_true",
                        help="one bench and netlist per unit instance of the top")
    args = parser.parse_args()

    ports, instances, spans = read_netlist(args.netlist)
    if args.top not in ports:
        fail(f"{args.netlist} holds no module {args.top}")
    if not args.split:
        write_unit(args.output, args.top, ports, instances, spans, None)
        return

    # Each unit goes to a directory named after its instance
    lines = open(args.netlist).readlines()
    children = [(kind, name) for kind, name in instances[args.top] if kind in ports]
    if not children:
        fail(f"{args.top} holds no unit instance")
    for kind, name in children:
        label = re.sub(r"[^\w.]", "_", name.lstrip("\\"))
        write_unit(os.path.join(args.output, label), kind, ports, instances, spans, lines)


if __name__ == "__main__":
    main()
