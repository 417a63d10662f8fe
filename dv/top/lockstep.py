#!/usr/bin/env python3
"""Lockstep comparison of a netlist and its RTL"""

import argparse
import re
import sys


def fail(text):
    print(f"lockstep: {text}", file=sys.stderr)
    sys.exit(1)


def read_ports(path, top):
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\(", text, re.M)
    if not match:
        fail(f"no module {top} in {path}")
    end = text.find("endmodule", match.end())
    body = text[match.end():end]
    ports = []
    for direction, width, names in re.findall(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*([^;]+);", body, re.M):
        for name in names.split(","):
            ports.append((direction, width, name.strip()))
    macros = re.findall(r"^\s*(fakeregfile_\w+|fakeram7_\w+)\s+(\\\S+|\w+)\s*\(", body, re.M)
    return ports, macros


def read_model_inputs(paths):
    inputs = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        match = re.search(r"^module\s+(\w+)", text, re.M)
        if not match:
            fail(f"no module in {path}")
        inputs[match.group(1)] = re.findall(r"^\s*input\s+(?:wire\s+)?(?:\[[^\]]+\]\s*)?(\w+)", text, re.M)
    return inputs


def rtl_path(name):
    # Turn an escaped flat name into the hierarchical path of the RTL
    name = name.lstrip("\\")
    parts = re.split(r"\.(?![^\[]*\])", name)
    return ".".join(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", default="hl_tdc")
    parser.add_argument("--rtl-top", default="hl_tdc_rtl")
    parser.add_argument("--parameter", action="append", default=[], help="NAME=VALUE of the RTL top")
    parser.add_argument("--output", required=True)
    parser.add_argument("models", nargs="+", help="simulation models of the macros")
    arguments = parser.parse_args()

    ports, macros = read_ports(arguments.netlist, arguments.top)
    if not ports:
        fail("no ports read")
    model_inputs = read_model_inputs(arguments.models)
    for cell, _ in macros:
        if cell not in model_inputs:
            fail(f"no simulation model of {cell}")
    print(f"lockstep: {len(ports)} ports and {len(macros)} macros of {arguments.top} in {arguments.netlist}")

    parameters = []
    for item in arguments.parameter:
        name, value = item.split("=", 1)
        parameters.append(f".{name}({value})")

    # Run the RTL top beside the netlist in tb_hl_tdc and compare every output
    # and every input pin of every macro on each clock
    lines = ["// Lockstep comparison of the netlist and its RTL", "", "module hl_tdc_lockstep;", ""]
    lines.append("  longint compared = 0;")
    lines.append("  longint differences = 0;")
    lines.append("  bit     reset_seen = 0;")
    lines.append("")
    for direction, width, name in ports:
        if direction == "output":
            lines.append(f"  wire {width + ' ' if width else ''}rtl_{name};")
    lines.append("")
    lines.append("  // Run the RTL on the inputs of the netlist")
    lines.append(f"  {arguments.rtl_top} #(")
    lines.append("      " + ",\n      ".join(parameters))
    lines.append("  ) u_rtl (")
    connections = []
    for direction, width, name in ports:
        source = f"tb_hl_tdc.{name}" if direction == "input" else f"rtl_{name}"
        connections.append(f"      .{name}({source})")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("  // Compare the bits that the RTL knows")
    lines.append("  task automatic check(string what, int width, logic [1023:0] rtl, logic [1023:0] netlist);")
    lines.append("    for (int index = 0; index < width; index++) begin")
    lines.append("      if (!$isunknown(rtl[index]) && rtl[index] !== netlist[index]) begin")
    lines.append("        differences++;")
    lines.append("        if (differences <= 20)")
    lines.append('          $error("lockstep: %s bit %0d is %b in the netlist and %b in the RTL at %0t", what, index,')
    lines.append("                 netlist[index], rtl[index], $time);")
    lines.append("        break;")
    lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  // Check from the first clock of the first reset, between clock edges")
    lines.append("  always @(negedge tb_hl_tdc.clk) begin")
    lines.append("    if (!tb_hl_tdc.rst_n) reset_seen <= 1;")
    lines.append("    if (reset_seen) begin")
    # Compare whole words first, and bit by bit only where they differ
    pairs = []
    for direction, width, name in ports:
        if direction == "output":
            pairs.append((f"output {name}", f"rtl_{name}", f"tb_hl_tdc.u_dut.{name}"))
    for cell, instance in macros:
        flat = instance if instance.startswith("\\") else "\\" + instance
        for pin in model_inputs[cell]:
            pairs.append((f"{instance.lstrip(chr(92))}.{pin}", f"u_rtl.{rtl_path(instance)}.{pin}",
                          f"tb_hl_tdc.u_dut.{flat} .{pin}"))
    lines.append(f"      compared += {len(pairs)};")
    for what, rtl, netlist in pairs:
        lines.append(f"      if ({rtl} !== {netlist})")
        lines.append(f'        check("{what}", $bits({rtl}), {rtl}, {netlist});')
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  final begin")
    lines.append('    if (compared == 0) $error("lockstep: nothing compared");')
    lines.append('    else if (differences == 0) $display("lockstep: netlist equal to the RTL in %0d checks", compared);')
    lines.append('    else $error("lockstep: %0d differences in %0d checks", differences, compared);')
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    lines.append("")
    lines.append("bind tb_hl_tdc hl_tdc_lockstep u_lockstep ();")
    with open(arguments.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"lockstep: wrote {arguments.output}")


if __name__ == "__main__":
    main()
