#!/usr/bin/env bash
#   apply_mutant.sh <table> <id> <source> <output>
set -euo pipefail

TABLE=$1
ID=$2
SOURCE=$3
OUTPUT=$4
LINE_DRIFT=40

row=$(awk -F'\t' -v id="$ID" '$1 == id' "$TABLE")
if [ -z "$row" ] || [ "$(wc -l <<< "$row")" -ne 1 ]; then
  echo "apply_mutant: no single row $ID in $TABLE" >&2
  exit 1
fi
IFS=$'\t' read -r _ _ _ file line old new _ <<< "$row"
if [ "$(basename "$file")" != "$(basename "$SOURCE")" ]; then
  echo "apply_mutant: row $ID is for $file, not $SOURCE" >&2
  exit 1
fi

# LINE
# Found by the rule of dv/mutants/run.sh: the recorded line, or else the
# nearest line within LINE_DRIFT that holds the old text.
at=$(WANT=$old awk -v at="$line" -v drift="$LINE_DRIFT" '
  BEGIN { want = ENVIRON["WANT"] }
  { text = $0; sub(/^[[:space:]]+/, "", text)
    if (text == want) { d = NR - at; if (d < 0) d = -d
      if (d <= drift && (best == "" || d < bestd)) { best = NR; bestd = d } } }
  END { print (best == "" ? 0 : best) }' "$SOURCE")
if [ "$at" -eq 0 ]; then
  echo "apply_mutant: old text of $ID not found near line $line" >&2
  exit 1
fi

# SUBSTITUTION AND RENAME
# The module takes the row id as a suffix, so a proof can hold the design and
# the mutant side by side.
module=$(awk '$1 == "module" { sub(/[^A-Za-z0-9_].*/, "", $2); print $2; exit }' "$SOURCE")
NEW_TEXT=$new MODULE=$module SUFFIX=$ID perl -pe "
  if (\$. == $at) { s/^(\\s*).*\$/\$1\$ENV{NEW_TEXT}/ }
  s/^module\\s+\\Q\$ENV{MODULE}\\E\\b/module \$ENV{MODULE}_\$ENV{SUFFIX}/" "$SOURCE" > "$OUTPUT"

changed=$(diff "$SOURCE" "$OUTPUT" | grep -c '^[<>]' || true)
if [ "$changed" -ne 4 ]; then
  echo "apply_mutant: expected the row's line and the module line to change, $changed lines differ" >&2
  exit 1
fi
echo "apply_mutant: $ID applied to $SOURCE line $at, module ${module}_$ID in $OUTPUT"
