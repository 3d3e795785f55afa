#!/usr/bin/env bash
# ============================================================================
# prove_seq.sh
# Sequential equivalence proof of one mutant from reset
# ============================================================================
#
# usage: dv/mutants/prove_seq.sh ID MODULE [OUTPUT:VALID...]
# Builds a miter of MODULE, the design against a copy with mutant ID, with
# shared inputs and reset held low in the first cycle, and proves with PDR
# that every output port is equal in every later cycle. An OUTPUT:VALID pair
# compares OUTPUT only in cycles in which VALID is set. A VALID of N bits
# guards an OUTPUT array of N elements one by one, element i (the highest
# bits of the flattened port first) under bit i. PROVE_ASSUME, when set, is
# an expression over the input ports that is assumed in every cycle, for a
# module whose only user drives an input within a range. Registers without
# a reset start at zero in both copies. Exits 0 only when the proof passes.
set -euo pipefail
cd "$(dirname "$0")/../.."

id=$1
module=$2
shift 2
root=$PWD
tree=$root/${BUILD:-build}/mutants/$id-seq
rm -rf "$tree"
mkdir -p "$tree"
cp -r rtl "$tree"/
python3 dv/mutants/mutate.py apply "$id" "$tree"

# ----------------------------------------------------------------------------
# Both designs as RTLIL
# ----------------------------------------------------------------------------

for side in gold gate; do
  base=$root
  [ "$side" = gate ] && base=$tree
  yosys -q -l "$tree/$side.log" -p "read_slang -D SYNTHESIS -I $base/rtl --top $module \
    $(sed "s|^|$base/|" rtl/flu.f | tr '\n' ' '); prep -top $module; async2sync; \
    rename $module ${side}_design; write_rtlil $tree/$side.il" > /dev/null
done

# ----------------------------------------------------------------------------
# Miter
# ----------------------------------------------------------------------------

PROVE_ASSUME=${PROVE_ASSUME:-} python3 - "$tree" "$@" << 'EOF'
import os
import re
import sys
from pathlib import Path

tree = Path(sys.argv[1])
guarded = dict(pair.split(":") for pair in sys.argv[2:])
ports = []
inside = False
for line in (tree / "gold.il").read_text().splitlines():
    if line.startswith("module ") and line.split()[1] == "\\gold_design":
        inside = True
    elif line.startswith("end") and inside and line.strip() == "end":
        break
    elif inside:
        match = re.match(r"\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)", line)
        if match:
            ports.append((match.group(3), int(match.group(1) or 1), match.group(2)))
for name in guarded.values():
    if name not in [port[0] for port in ports]:
        sys.exit(f"no port {name}")

lines = ["module miter ("]
inputs = [port for port in ports if port[2] == "input"]
lines.append(",\n".join(f"  input [{width - 1}:0] {name}" for name, width, _ in inputs))
lines.append(");")
for side in ("gold", "gate"):
    for name, width, direction in ports:
        if direction == "output":
            lines.append(f"  wire [{width - 1}:0] {side}_{name};")
    connections = [f".{name}({name})" if direction == "input" else f".{name}({side}_{name})"
                   for name, _, direction in ports]
    lines.append(f"  {side}_design {side} ({', '.join(connections)});")
lines.append("  reg first = 1'b1;")
lines.append("  always @(posedge clk_i) first <= 1'b0;")
lines.append("  always @* if (first) assume (!rst_ni);")
if os.environ.get("PROVE_ASSUME"):
    lines.append(f"  always @* assume ({os.environ['PROVE_ASSUME']});")
widths = {name: width for name, width, _ in ports}
for name, width, direction in ports:
    if direction != "output":
        continue
    valid_width = widths[guarded[name]] if name in guarded else 1
    if valid_width > 1:
        if width % valid_width != 0:
            sys.exit(f"{name} is no array of {valid_width} elements")
        size = width // valid_width
        for element in range(valid_width):
            low = (valid_width - 1 - element) * size
            part = f"[{low + size - 1}:{low}]"
            lines.append(f"  always @* if (!first && gold_{guarded[name]}[{element}]) "
                         f"assert (gold_{name}{part} == gate_{name}{part});")
        continue
    condition = "!first"
    if name in guarded:
        condition += f" && gold_{guarded[name]}"
    lines.append(f"  always @* if ({condition}) assert (gold_{name} == gate_{name});")
lines.append("endmodule")
(tree / "miter.sv").write_text("\n".join(lines) + "\n")
EOF

cat > "$tree/$id.sby" << EOF
[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -sv -formal miter.sv
hierarchy -top miter
proc
flatten
setundef -zero -init
opt_clean

[files]
$tree/gold.il
$tree/gate.il
$tree/miter.sv
EOF

cd "$tree"
sby -f "$id.sby" > sby.log 2>&1 || true
tail -3 sby.log
grep -q "DONE (PASS" sby.log
