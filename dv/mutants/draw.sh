#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines with shuf and pick each line's fault
# =============================================================================
# Usage: dv/mutants/draw.sh COUNT FILE... >> dv/mutants/mutants.tsv
# Lines are drawn once with shuf from a fixed random source, so a draw can be
# repeated. Each drawn line gets the first operator of the fixed list that it
# contains. Rows are appended, never rewritten.
set -euo pipefail

count=$1
shift
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT
head -c 1048576 < <(yes deyang-imd-mutants) > "$seed_file"

# Fixed operator list, in priority order: pattern@replacement
operators=(
  " == @ != "
  " != @ == "
  " && @ || "
  " || @ && "
  " + @ - "
  " - @ + "
  " < @ <= "
  " > @ >= "
  " >= @ > "
  "1'b1@1'b0"
  "1'b0@1'b1"
)

# Candidate lines: code, not comments, declarations or assertions
for file in "$@"; do
  awk -v f="$file" '
    /^\s*\/\// { next }
    /assert property|cover property|^\s*(input|output|logic|localparam|parameter|typedef|import)/ { next }
    /`ifndef SYNTHESIS/ { skip = 1 }
    /`endif/ { skip = 0; next }
    skip { next }
    /( == | != | && | \|\| | \+ | - | < | > | >= |1.b1|1.b0)/ { printf "%s\t%d\t%s\n", f, NR, $0 }
  ' "$file"
done | shuf -n "$count" --random-source="$seed_file" | while IFS=$'\t' read -r file line text; do
  for entry in "${operators[@]}"; do
    old=${entry%%@*}
    new=${entry#*@}
    if [[ "$text" == *"$old"* ]]; then
      mutated=${text/"$old"/"$new"}
      printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$(echo "$text" | sed 's/^\s*//')" "$(echo "$mutated" | sed 's/^\s*//')"
      break
    fi
  done
done
