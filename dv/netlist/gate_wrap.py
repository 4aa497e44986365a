#!/usr/bin/env python3
# ==============================================================================
# gate_wrap.py
# Unit netlist behind the unit's own RTL ports
# ==============================================================================
"""Places a unit netlist behind the port list of the unit's RTL module."""

import argparse
import re
import sys

CONTROL_WORDS = {"valid", "ready", "pready", "irq", "pending", "done", "busy", "idle",
                 "awvalid", "wvalid", "bready", "arvalid", "rready"}
CONTROL_LEADS = {"valid", "ready", "idle"}
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s*(\[[^\]]+\])?\s*(\\\S+|\w+)\s*;")


def rtl_header(path, unit):
    text = open(path).read()
    text = re.sub(r"//[^\n]*", "", text)
    start = re.search(r"\bmodule\s+" + unit + r"\b", text)
    if not start:
        sys.exit(f"gate_wrap.py: no module {unit} in {path}")
    depth = 0
    opened = False
    for index in range(start.start(), len(text)):
        if text[index] == "(":
            depth += 1
            opened = True
        elif text[index] == ")":
            depth -= 1
            if opened and depth == 0 and text[index + 1:].lstrip().startswith(";"):
                end = text.index(";", index)
                return text[start.start():end + 1]
    sys.exit(f"gate_wrap.py: port list of {unit} not closed in {path}")


def netlist_modules(text):
    return re.findall(r"^module\s+(\S+?)\s*\(", text, re.M)


def rename(text, unit):
    names = set(netlist_modules(text))
    prefix = unit + "_gate__"

    def new_name(name):
        return unit + "_gate" if name == unit else prefix + name

    out = []
    for line in text.splitlines(keepends=True):
        match = re.match(r"^(module\s+|\s+)([^\s(]+)[\s(]", line)
        if match and match.group(2) in names:
            line = match.group(1) + new_name(match.group(2)) + line[match.end(2):]
        out.append(line)
    return "".join(out)


def top_ports(text, unit):
    body = re.search(r"^module\s+" + re.escape(unit) + r"\s*\(.*?^endmodule",
                     text, re.M | re.S)
    if not body:
        sys.exit(f"gate_wrap.py: no module {unit} in the netlist")
    ports = []
    for line in body.group(0).splitlines():
        match = PORT_DECL.match(line)
        if match:
            direction, width, name = match.groups()
            ports.append((direction, width or "", name.lstrip("\\")))
        elif re.match(r"^\s*(wire|sg13g2|RM_|assign)", line):
            break
    return ports


def is_control(port):
    member = port.split(".")[-1]
    words = re.sub(r"_[io]$", "", member).split("_")
    return (words[-1] in CONTROL_WORDS or words[0] in CONTROL_LEADS
            or words == ["irq", "err"] or member.endswith("rsp_err"))


def wire_name(port):
    return "gate_" + re.sub(r"\W", "_", port)


def wrapper(unit, header, ports, instances):
    lines = [header, ""]
    for instance in instances:
        lines.append(f"  {instance}")
    if instances:
        lines.append("")
    lines.append("  // netlist ports")
    for direction, width, name in ports:
        if "." in name:
            lines.append(f"  logic {width} {wire_name(name)};")
    lines.append("")

    lines.append(f"  {unit}_gate u_gate (")
    connections = []
    for direction, width, name in ports:
        signal = wire_name(name) if "." in name else name
        connections.append(f"      .\\{name} ({signal})")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    # Synthesis packs an array or struct member with its left element or first
    # field in the high bits, which is the order of a streaming concatenation.
    lines.append("  // interface members")
    for direction, width, name in ports:
        if "." not in name:
            continue
        if direction == "output":
            lines.append(f"  always_comb {{>>{{{name}}}}} = {wire_name(name)};")
        else:
            lines.append(f"  assign {wire_name(name)} = {{>>{{{name}}}}};")
    lines.append("")

    controls = [(name, wire_name(name) if "." in name else name)
                for direction, width, name in ports
                if direction == "output" and is_control(name)]
    # Checked at the falling edge, once a reset has been applied and released
    lines.append("  // control outputs known after reset")
    lines.append("  logic reset_seen = 1'b0;")
    lines.append("")
    lines.append("  always @(posedge clk_i) begin")
    lines.append("    if (rst_ni === 1'b0) reset_seen <= 1'b1;")
    lines.append("  end")
    lines.append("")
    lines.append("  always @(negedge clk_i) begin")
    lines.append("    if (reset_seen && rst_ni === 1'b1) begin")
    for name, signal in controls:
        lines.append(f"      if ($isunknown({signal}))")
        lines.append(f"        $error(\"netlist {unit}: control output {name} unknown: %b\", {signal});")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", [name for name, signal in controls]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--unit", required=True)
    parser.add_argument("--rtl", required=True, help="source file of the unit's RTL module")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True, help="netlist and wrapper, one file")
    parser.add_argument("--instance", action="append", default=[],
                        help="an instance to place in the wrapper, such as a stand-in scope")
    args = parser.parse_args()

    text = open(args.netlist).read()
    ports = top_ports(text, args.unit)
    if not ports:
        sys.exit(f"gate_wrap.py: no ports of {args.unit} in the netlist")
    header = rtl_header(args.rtl, args.unit)
    body, controls = wrapper(args.unit, header, ports, args.instance)
    if not controls:
        sys.exit(f"gate_wrap.py: no control output of {args.unit} found")

    with open(args.out, "w") as handle:
        handle.write(f"// Written by dv/netlist/gate_wrap.py from the netlist of {args.unit}\n")
        handle.write(rename(text, args.unit))
        handle.write("\n")
        handle.write(body)
    print(f"{args.unit}: {len(ports)} ports, control outputs checked: {' '.join(controls)}")


if __name__ == "__main__":
    main()
