#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Draw mutant lines with shuf and append them to the table
# ============================================================================
#
# usage: dv/mutants/draw.sh UNIT TEST COUNT FILE...
# Draws COUNT lines from the FILEs of one unit, half from control lines and
# half from the others, and appends one row a line to mutants.tsv with the
# fault chosen by mutate.py. Rows already in the table are never redrawn.
# DRAW_SALT changes the random source for a later draw of the same unit.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
test=$2
count=$3
shift 3
table=dv/mutants/mutants.tsv
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT

# Fixed random source, so that a draw can be repeated from the same tree
python3 -c "import sys; sys.stdout.write(('fluela-$unit${DRAW_SALT:-}' * 8192)[:65536])" > "$seed_file"

# DRAW_KIND=control or data draws every line of that kind, to replace a row
# of that kind that left the table
case "${DRAW_KIND:-}" in
  control) control_count=$count ;;
  data)    control_count=0 ;;
  *)       control_count=$(( (count + 1) / 2 )) ;;
esac
data_count=$(( count - control_count ))

{
  if [ "$control_count" -gt 0 ]; then
    python3 dv/mutants/mutate.py candidates control "$@" | python3 dv/mutants/mutate.py unused \
      | shuf --random-source="$seed_file" -n "$control_count"
  fi
  if [ "$data_count" -gt 0 ]; then
    python3 dv/mutants/mutate.py candidates data "$@" | python3 dv/mutants/mutate.py unused \
      | shuf --random-source="$seed_file" -n "$data_count"
  fi
} | while IFS=$'\t' read -r file line kind; do
  python3 dv/mutants/mutate.py row "$unit" "$test" "$file" "$line" "$kind" >> "$table"
done
