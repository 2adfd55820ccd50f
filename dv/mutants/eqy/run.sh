#!/usr/bin/env bash
# =============================================================================
# run.sh : prove mutant rows equivalent with eqy
# =============================================================================
# Usage: dv/mutants/eqy/run.sh M17 [M21 ...], from the repository root.
set -euo pipefail
table=dv/mutants/mutants.tsv
status=0

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "FAIL $id: no such row"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"

  # Mutated copy of the one file, where the .eqy gate script reads it
  work=build/eqy/$id
  rm -rf "$work"
  mkdir -p "$work/$(dirname "$file")"
  OLD="$old" NEW="$new" LINE="$line" python3 -c '
import os, sys
lines = open(sys.argv[1]).readlines()
# The line is found by its text nearest its drawn number, as the mutant runner does
places = [n for n, text in enumerate(lines) if text.rstrip("\n") == os.environ["OLD"]]
if places:
    index = min(places, key=lambda n: abs(n + 1 - int(os.environ["LINE"])))
    lines[index] = os.environ["NEW"] + "\n"
sys.stdout.writelines(lines)' "$file" >"$work/$file"
  if cmp -s "$file" "$work/$file"; then
    echo "FAIL $id: fault not applied"
    status=1
    continue
  fi

  if eqy -d "$work/proof" "dv/mutants/eqy/$id.eqy" >"$work/eqy.log" 2>&1 \
      && [ -f "$work/proof/PASS" ]; then
    echo "PASS $id: equivalent"
  else
    echo "FAIL $id: see $work/eqy.log"
    status=1
  fi
done
exit $status
