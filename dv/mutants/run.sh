#!/usr/bin/env bash
# ============================================================================
# run.sh
# Apply each mutant to a copy and run its test
# ============================================================================
#
# usage: dv/mutants/run.sh [ID...]
# A mutant is killed when its test fails, its assertion fires or the
# testbench's cycle watchdog ends the run. A mutant that does not build is
# reported as such and is never counted as killed.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"
ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  mapfile -t ids < <(grep -v -e '^id' -e '^#' "$table" | cut -f1)
fi

survivors=0
for id in "${ids[@]}"; do
  test=$(awk -F'\t' -v id="$id" '$1 == id {print $9}' "$table")
  tree=$work/$id
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r rtl dv tools Makefile "$tree"/
  if ! python3 dv/mutants/mutate.py apply "$id" "$tree"; then
    echo "ERROR $id could not be applied"
    survivors=$((survivors + 1))
    continue
  fi
  unit=${test#unit-}
  if ! make -C "$tree" BUILD=build "compile-unit-$unit" > "$tree/compile.log" 2>&1; then
    echo "BUILD ERROR $id ($test): not a kill, the row leaves the table"
    survivors=$((survivors + 1))
    continue
  fi
  # First seed of the unit's list; a wall-clock time-out is never a kill
  seed=$(awk 'NR == 1 {print $1}' "dv/unit/$unit/seeds" 2>/dev/null)
  timeout 600 make -C "$tree" BUILD=build UNIT_SEEDS="${seed:-1}" "$test" > "$tree/run.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ]; then
    if grep -q "^$id[[:space:]]" dv/mutants/waivers 2>/dev/null; then
      echo "WAIVED $id ($test): $(grep "^$id[[:space:]]" dv/mutants/waivers | cut -f2-)"
    else
      echo "SURVIVED $id ($test)"
      survivors=$((survivors + 1))
    fi
  elif [ "$status" -eq 124 ]; then
    echo "TIMEOUT $id ($test): not a kill"
    survivors=$((survivors + 1))
  else
    echo "KILLED $id ($test)"
  fi
done

[ "$survivors" -eq 0 ]
