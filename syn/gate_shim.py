#!/usr/bin/env python3
# ============================================================================
# gate_shim.py
# Wraps a flat netlist in its unit's RTL ports
# ============================================================================

"""Usage: gate_shim.py RTL.sv NETLIST.v TOP OUT_DIR

Writes OUT_DIR/netlist.v, the netlist with its top renamed TOP_gates, and
OUT_DIR/shim.sv, a module TOP with the ports of the RTL that connects it.
"""

import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+(.+?)\s*\b(\w+)\s*((?:\[[^\]]*\]\s*)*),?\s*(//.*)?$")


def rtl_header(rtl, top):
    lines = Path(rtl).read_text().splitlines()
    start = next((i for i, line in enumerate(lines) if re.match(rf"^module\s+{top}\b", line)), None)
    if start is None:
        sys.exit(f"gate_shim: no module {top} in {rtl}")
    end = next((i for i in range(start, len(lines)) if re.match(r"^\s*\)\s*;", lines[i])), None)
    if end is None:
        sys.exit(f"gate_shim: no end of the ports of {top}")
    return lines[start:end + 1]


def netlist_widths(text, top):
    match = re.search(rf"^\s*module\s+{top}\b(.*?)^\s*endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"gate_shim: no module {top} in the netlist")
    widths = {}
    for line in match.group(1).splitlines():
        found = re.match(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", line)
        if found:
            width = abs(int(found.group(2)) - int(found.group(3))) + 1 if found.group(2) else 1
            widths[found.group(4)] = width
    return widths


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__)
    rtl, netlist, top, out_dir = sys.argv[1:]
    out = Path(out_dir)
    gates = f"{top}_gates"

    text = Path(netlist).read_text(errors="replace")
    widths = netlist_widths(text, top)
    renamed, count = re.subn(rf"^(\s*module\s+){top}\b", rf"\g<1>{gates}", text, flags=re.M)
    if count != 1:
        sys.exit(f"gate_shim: module {top} found {count} times in the netlist")
    (out / "netlist.v").write_text(renamed)

    header = rtl_header(rtl, top)
    ports = []
    for line in header:
        found = PORT.match(line)
        if found:
            ports.append((found.group(1), found.group(3), bool(found.group(4).strip())))
    names = {name for _, name, _ in ports}
    if names != set(widths):
        sys.exit(f"gate_shim: ports differ, RTL only {sorted(names - set(widths))}, "
                 f"netlist only {sorted(set(widths) - names)}")

    # Unpacked arrays are flattened with element 0 in the upper bits
    body = []
    connections = []
    for direction, name, unpacked in ports:
        if not unpacked:
            connections.append((name, name))
            continue
        flat = f"{name}_flat"
        body.append(f"  logic [{widths[name] - 1}:0] {flat};")
        if direction == "input":
            body.append(f"  assign {flat} = {{>>{{{name}}}}};")
        else:
            body.append(f"  assign {{>>{{{name}}}}} = {flat};")
        connections.append((name, flat))

    lines = header + [""] + body + ["", f"  {gates} u_gates ("]
    for index, (port, signal) in enumerate(connections):
        comma = "," if index < len(connections) - 1 else ""
        lines.append(f"      .{port}({signal}){comma}")
    lines += ["  );", "", "endmodule"]
    (out / "shim.sv").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
