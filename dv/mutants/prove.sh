#!/usr/bin/env bash
# ============================================================================
# prove.sh
# Equivalence proof of one mutant against the design
# ============================================================================
#
# usage: dv/mutants/prove.sh ID MODULE [OUTPUT:VALID...]
# Applies mutant ID to a copy and proves MODULE of the copy (gate) equivalent
# to the design's (gold). Exits 0 only when every output is proved. eqy runs
# the proof in one partition (EQY_MERGE=0 leaves one per register) with
# EQY_DEPTH (10) steps of local proof before the unbounded induction, on
# EQY_JOBS (2) jobs. PROVE_ENGINE=equiv runs the synthesis front end's
# equivalence passes in one process instead, over EQY_DEPTH (2) steps. RAM
# wrappers are cut out in both designs, and PROVE_CUT=all cuts out every
# submodule but those of the mutated file. An OUTPUT:VALID pair compares OUTPUT
# only while VALID is set, and EQY_NOMATCH (comma-separated) names registers
# of the module that are not paired.
set -euo pipefail
cd "$(dirname "$0")/../.."

id=$1
module=$2
shift 2
root=$PWD
tree=$root/${BUILD:-build}/mutants/$id-eqy
rm -rf "$tree"
mkdir -p "$tree"
cp -r rtl "$tree"/
python3 dv/mutants/mutate.py apply "$id" "$tree"

# ----------------------------------------------------------------------------
# RAM wrappers as black boxes
# ----------------------------------------------------------------------------

# Every instance of a RAM wrapper is cut out. Its outputs become inputs shared
# by both designs and its inputs become compared outputs, so the proof holds
# for any contents and the macro models never enter it. A wrapper file that
# holds the mutant is not cut.
mutated=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' dv/mutants/mutants.tsv)
boxes=""
for wrapper in rtl/flu_ram_*.sv; do
  [ "$wrapper" = "$mutated" ] && continue
  boxes="$boxes $(basename "$wrapper" .sv)\$*"
done

# PROVE_CUT=all cuts out every submodule whose file does not hold the mutant
if [ "${PROVE_CUT:-ram}" = all ]; then
  for file in rtl/flu_*.sv; do
    name=$(basename "$file" .sv)
    case "$file" in "$mutated" | rtl/flu_ram_* | *_pkg.sv | "rtl/$module.sv") continue ;; esac
    boxes="$boxes $name\$*"
  done
fi
macros=$(ls dv/macros/*.sv | sed "s|^|$root/|" | tr '\n' ' ')

read_design() {
  echo "read_slang -D SYNTHESIS -Wno-error=index-oob -I $1/rtl --keep-hierarchy --top $module $(sed "s|^|$1/|" rtl/flu.f | tr '\n' ' ') $macros"
  echo "blackbox$boxes"
  echo "hierarchy -top $module"
  echo "flatten"
  echo "expose -evert$(sed 's/ / t:/g' <<< "$boxes")"
  echo "hierarchy -top $module"
  echo "prep -top $module"
  echo "memory_map"
  echo "opt_clean"
  echo "async2sync"
}

# ----------------------------------------------------------------------------
# Outputs compared only while their valid is set
# ----------------------------------------------------------------------------

# Each design is read into RTLIL and wrapped by a module of the same ports that
# drives a guarded output to zero while its valid is low. The raw output and the
# registers named in EQY_NOMATCH are left unmatched, so that they are proved
# inside the partition of the guarded output rather than as cut points.
guard_script() {
  echo "read_rtlil $tree/$1_core.il"
  echo "read_verilog -sv $tree/guard.v"
  echo "hierarchy -top $module"
  echo "flatten"
  echo "opt_clean"
}

if [ "$#" -gt 0 ]; then
  for side in gold gate; do
    base=$root
    [ "$side" = gate ] && base=$tree
    { read_design "$base"; echo "rename $module ${module}_core"; echo "write_rtlil $tree/${side}_core.il"; } \
      > "$tree/${side}_core.ys"
    yosys -q -l "$tree/${side}_core.log" -s "$tree/${side}_core.ys" > /dev/null
  done
  python3 - "$tree" "$module" "$@" << 'EOF'
import re
import sys
from pathlib import Path

tree = Path(sys.argv[1])
module = sys.argv[2]
guarded = dict(pair.split(":") for pair in sys.argv[3:])
ports = []
inside = False
for line in (tree / "gold_core.il").read_text().splitlines():
    if line.startswith("module ") and line.split()[1] == f"\\{module}_core":
        inside = True
    elif inside and line.strip() == "end" and not line.startswith(" "):
        break
    elif inside:
        match = re.match(r"\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)", line)
        if match:
            ports.append((match.group(3), int(match.group(1) or 1), match.group(2)))
names = [port[0] for port in ports]
for output, valid in guarded.items():
    if output not in names or valid not in names:
        sys.exit(f"no port {output} or {valid}")

lines = [f"module {module} ("]
lines.append(",\n".join(f"  {direction} [{width - 1}:0] {name}" for name, width, direction in ports))
lines.append(");")
connections = []
for name, width, direction in ports:
    if name in guarded:
        lines.append(f"  wire [{width - 1}:0] raw_{name};")
        lines.append(f"  assign {name} = {guarded[name]} ? raw_{name} : {width}'d0;")
        connections.append(f".{name}(raw_{name})")
    else:
        connections.append(f".{name}({name})")
lines.append(f"  {module}_core u_core ({', '.join(connections)});")
lines.append("endmodule")
(tree / "guard.v").write_text("\n".join(lines) + "\n")
EOF
fi

{
  echo ""
  echo "[gold]"
  if [ "$#" -gt 0 ]; then guard_script gold; else read_design "$root"; fi
  echo ""
  echo "[gate]"
  if [ "$#" -gt 0 ]; then guard_script gate; else read_design "$tree"; fi
  echo ""
  if [ "$#" -gt 0 ]; then
    echo "[match *]"
    for pair in "$@"; do
      echo "gold-nomatch raw_${pair%%:*}"
      echo "gate-nomatch raw_${pair%%:*}"
      echo "gold-nomatch u_core.${pair%%:*}"
      echo "gate-nomatch u_core.${pair%%:*}"
    done
    for name in $(tr , " " <<< "${EQY_NOMATCH:-}"); do
      echo "gold-nomatch u_core.$name"
      echo "gate-nomatch u_core.$name"
    done
    echo ""
  fi
  if [ "${EQY_MERGE:-1}" = 1 ]; then
    echo "[partition *]"
    echo "merge *"
    echo ""
  fi
  echo "[strategy sat]"
  echo "use sat"
  echo "depth ${EQY_DEPTH:-10}"
} > "$tree/$id.eqy"

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

cd "$tree"
if [ "${PROVE_ENGINE:-eqy}" = equiv ]; then
  # Equivalence passes of the synthesis front end in one process
  {
    for pair in "$@"; do
      echo "raw_${pair%%:*}"
      echo "u_core.${pair%%:*}"
    done
    for name in $(tr , " " <<< "${EQY_NOMATCH:-}"); do
      echo "u_core.$name"
    done
  } > blacklist.txt
  {
    for side in gold gate; do
      base=$root
      [ "$side" = gate ] && base=$tree
      if [ "$#" -gt 0 ]; then guard_script "$side"; else read_design "$base"; fi
      echo "rename $module $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make -blacklist blacklist.txt gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_struct"
    echo "equiv_simple -seq ${EQY_DEPTH:-2}"
    echo "equiv_induct -seq ${EQY_DEPTH:-2}"
    echo "equiv_status -assert"
  } > "$id.ys"
  yosys -q -l equiv.log -s "$id.ys" > /dev/null 2>&1 || true
  grep -A3 "Found .* \$equiv cells" equiv.log | tail -4
  grep -q "Equivalence successfully proven" equiv.log
else
  eqy -f -j "${EQY_JOBS:-2}" ${EQY_OPTIONS:-} "$id.eqy" > eqy.log 2>&1 || true
  tail -3 eqy.log
  grep -q "Successfully proved designs equivalent" eqy.log
fi
