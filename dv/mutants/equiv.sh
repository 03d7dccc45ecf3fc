#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove listed survivors equivalent with eqy
# =============================================================================
# Usage: dv/mutants/equiv.sh [ID...], every proof under equiv/ by default.
# Each proof equiv/ID.eqy names the original tree @GOLD@ and the mutated copy
# @GATE@. A proof that fails, errors or does not finish fails the run.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(ls dv/mutants/equiv/*.eqy 2> /dev/null | xargs -n1 basename | sed 's/\.eqy$//')
fi

status=0
for id in "${ids[@]}"; do
  work=build/equiv/$id
  rm -rf "$work"
  mkdir -p "$work/gate"
  git ls-files -z rtl | xargs -0 cp --parents -t "$work/gate"

  IFS=$'\t' read -r _ _ file line old new _ < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  found=$(awk -v old="$old" -v want="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == old { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$work/gate/$file")
  if [[ -z "$found" ]]; then
    echo "$id GONE (old text no longer in $file)"
    status=1
    continue
  fi
  MUTANT_NEW="$new" awk -v n="$found" '
    NR == n { indent = $0; sub(/[^ \t].*$/, "", indent); print indent ENVIRON["MUTANT_NEW"]; next }
    { print }' "$work/gate/$file" > "$work/mutant.sv" && mv "$work/mutant.sv" "$work/gate/$file"

  sed -e "s#@GOLD@#$PWD#g" -e "s#@GATE@#$PWD/$work/gate#g" "dv/mutants/equiv/$id.eqy" > "$work/$id.eqy"
  if (cd "$work" && timeout "${EQUIV_TIMEOUT:-3600}" eqy -j "${EQUIV_JOBS:-1}" -f "$id.eqy" > eqy.log 2>&1) &&
    grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
    echo "$id proved equivalent ($work/eqy.log)"
  else
    echo "$id NOT PROVED ($work/eqy.log)"
    status=1
  fi
done
exit $status
