#!/usr/bin/env bash
# ============================================================================
# run.sh
# Apply each mutant to a copy and run its test
# ============================================================================
#
# usage: dv/mutants/run.sh [ID...]
# A mutant is killed when its test fails, its assertion fires or the
# testbench's cycle watchdog ends the run. A build error, a wall-clock
# time-out or a run that ends without a test verdict is never a kill.
# MUTANT_JOBS (4) mutants run at once, each for at most MUTANT_TIMEOUT (300) s.
# A row of equivalent counts while the hash of its file matches. Otherwise
# its proof runs again, for at most PROOF_TIMEOUT (1800) s.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers
equivalent=dv/mutants/equivalent
work=${BUILD:-build}/mutants

# ----------------------------------------------------------------------------
# One mutant in its own copy
# ----------------------------------------------------------------------------

if [ "${1:-}" = "--one" ]; then
  id=$2
  test=$(awk -F'\t' -v id="$id" '$1 == id {print $9}' "$table")
  tree=$work/$id
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r rtl dv tools Makefile "$tree"/
  if ! python3 dv/mutants/mutate.py apply "$id" "$tree" > "$tree/apply.log" 2>&1; then
    echo "$id  ERROR     $test  $(head -1 "$tree/apply.log")"
    exit 0
  fi
  if ! make -C "$tree" BUILD=build "compile-$test" > "$tree/compile.log" 2>&1; then
    echo "$id  BUILD     $test  does not build, see $tree/compile.log"
    exit 0
  fi

  # Every seed of the unit's list
  timeout "${MUTANT_TIMEOUT:-300}" make -C "$tree" BUILD=build "$test" > "$tree/run.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ]; then
    reason=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waivers" 2>/dev/null)
    proof_file=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$equivalent" 2>/dev/null)
    if [ -n "$proof_file" ]; then
      proof_hash=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' "$equivalent")
      proof_command=$(awk -F'\t' -v id="$id" '$1 == id {print $4}' "$equivalent")
      current_hash=$(sha256sum "$proof_file" 2>/dev/null | cut -d' ' -f1)
      # A proof counts only on the file it was run on. On a changed file the
      # proof runs again, and a mutant it does not prove survives.
      if [ -n "$current_hash" ] && [ "$current_hash" = "$proof_hash" ]; then
        echo "$id  PROVED    $test  equivalent, $proof_file unchanged since: $proof_command"
      elif timeout "${PROOF_TIMEOUT:-1800}" env $proof_command > "$tree/proof.log" 2>&1; then
        echo "$id  PROVED    $test  equivalent, proof run again on the changed $proof_file (new hash $current_hash): $proof_command"
      else
        echo "$id  SURVIVED  $test  $proof_file changed since the proof, and the proof run again failed (see $tree/proof.log)"
      fi
    elif [ -n "$reason" ]; then
      echo "$id  WAIVED    $test  $reason"
    else
      echo "$id  SURVIVED  $test"
    fi
  elif [ "$status" -eq 124 ]; then
    echo "$id  TIMEOUT   $test"
  elif grep -q "^FAIL unit" "$tree/run.log"; then
    echo "$id  KILLED    $test  $(grep -m1 '^FAIL unit' "$tree/run.log" | cut -d' ' -f3-5)"
  else
    echo "$id  ERROR     $test  no test verdict, see $tree/run.log"
  fi
  exit 0
fi

# ----------------------------------------------------------------------------
# All mutants in parallel
# ----------------------------------------------------------------------------

mkdir -p "$work"
ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  mapfile -t ids < <(grep -v -e '^id' -e '^#' "$table" | cut -f1)
fi
results=$work/results.txt

start=$SECONDS
printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-4}" -n 1 "$0" --one | tee "$results"
elapsed=$((SECONDS - start))

count() { grep -c "^M[0-9]*  $1 " "$results"; }
killed=$(count KILLED)
proved=$(count PROVED)
waived=$(count WAIVED)
failed=$(( ${#ids[@]} - killed - proved - waived ))
waiver_rows=$(grep -c . "$waivers" 2>/dev/null)
echo "mutants ${#ids[@]}: killed $killed, proved equivalent $proved, waived $waived, not killed $failed; waivers listed ${waiver_rows:-0} (at most 2); wall time ${elapsed} s"
[ "$failed" -eq 0 ] && [ "${waiver_rows:-0}" -le 2 ]
