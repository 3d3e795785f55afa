#!/usr/bin/env python3
# ============================================================================
# gate_watch.py
# Writes an unknown-value watch on a netlist's outputs
# ============================================================================

"""Usage: gate_watch.py NETLIST TOP OUT.sv"""

import re
import sys


def output_ports(netlist, top):
    text = open(netlist, errors="replace").read()
    match = re.search(r"^\s*module\s+" + re.escape(top) + r"\b(.*?)^\s*endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"gate_watch: no module {top} in {netlist}")
    ports = []
    for line in match.group(1).splitlines():
        found = re.match(r"^\s*output\s+(?:wire\s+)?(\[(\d+):(\d+)\]\s*)?(\w+)\s*;", line)
        if found:
            width = abs(int(found.group(2)) - int(found.group(3))) + 1 if found.group(1) else 1
            ports.append((found.group(4), width))
    if not ports:
        sys.exit(f"gate_watch: no outputs of {top} found")
    return ports


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    netlist, top, out = sys.argv[1:]
    ports = output_ports(netlist, top)

    lines = ["module flu_gate_watch ("]
    lines.append("    input logic clk_i,")
    lines.append("    input logic rst_ni,")
    for index, (name, width) in enumerate(ports):
        comma = "," if index < len(ports) - 1 else ""
        lines.append(f"    input logic [{width - 1}:0] {name}{comma}")
    lines.append(");")
    lines.append("")
    lines.append("  bit reset_seen;")
    lines.append(f"  int unsigned unknown_cycles[{len(ports)}];")
    lines.append("  int unsigned cycles;")
    lines.append("")
    lines.append("  always @(posedge clk_i or negedge rst_ni) begin")
    lines.append("    if (!rst_ni) begin")
    lines.append("      reset_seen <= 1'b1;")
    lines.append("    end else if (reset_seen) begin")
    lines.append("      cycles <= cycles + 1;")
    for index, (name, _) in enumerate(ports):
        lines.append(f"      if ($isunknown({name})) unknown_cycles[{index}] <= unknown_cycles[{index}] + 1;")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  final begin")
    lines.append('    $display("GATE WATCH %0d cycles after reset", cycles);')
    for index, (name, width) in enumerate(ports):
        lines.append(f"    if (unknown_cycles[{index}] != 0)")
        lines.append(f'      $display("GATE WATCH unknown {name} width {width} in %0d cycles", '
                     f'unknown_cycles[{index}]);')
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    lines.append("")
    connections = ["clk_i", "rst_ni"] + [name for name, _ in ports]
    lines.append(f"bind {top} flu_gate_watch u_gate_watch (")
    for index, name in enumerate(connections):
        comma = "," if index < len(connections) - 1 else ""
        lines.append(f"    .{name}({name}){comma}")
    lines.append(");")
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
