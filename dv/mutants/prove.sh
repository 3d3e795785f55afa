#!/usr/bin/env bash
# ============================================================================
# prove.sh
# Equivalence proof of one mutant against the design
# ============================================================================
#
# usage: dv/mutants/prove.sh ID MODULE
# Applies mutant ID to a copy and runs eqy on MODULE, the design as gold and
# the copy as gate, in one partition with every output port compared. Exits 0 only when eqy
# proves every partition equivalent. EQY_DEPTH (10) sets the sequential depth
# of the local proofs, and the induction that follows them is unbounded.
# EQY_MERGE=0 leaves eqy's own partitions, one per matched register, which
# finishes where the single partition does not.
set -euo pipefail
cd "$(dirname "$0")/../.."

id=$1
module=$2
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
macros=$(ls dv/macros/*.sv | sed "s|^|$root/|" | tr '\n' ' ')

read_design() {
  echo "read_slang -D SYNTHESIS -I $1/rtl --keep-hierarchy --top $module $(sed "s|^|$1/|" rtl/flu.f | tr '\n' ' ') $macros"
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

{
  echo ""
  echo "[gold]"
  read_design "$root"
  echo ""
  echo "[gate]"
  read_design "$tree"
  echo ""
  if [ "${EQY_MERGE:-1}" = 1 ]; then
    echo "[partition *]"
    echo "merge *"
    echo ""
  fi
  echo "[strategy sat]"
  echo "use sat"
  echo "depth ${EQY_DEPTH:-10}"
} > "$tree/$id.eqy"

cd "$tree"
eqy -f -j "${EQY_JOBS:-2}" ${EQY_OPTIONS:-} "$id.eqy" > eqy.log 2>&1 || true
tail -3 eqy.log
grep -q "Successfully proved designs equivalent" eqy.log
