#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each listed mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [UNIT...]
# Reads dv/mutants/mutants.tsv (id, unit, file, line, old, new, test). Each
# mutant is applied to a fresh copy of the tree under build/mutants/, and its
# test target is run there. A test failure, including the cycle watchdog,
# kills the mutant. A build error is reported as such and is no kill.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
units=("$@")
survivors=0
errors=0
killed=0

while IFS=$'\t' read -r id unit file line old new test; do
  [[ "$id" == "id" || -z "$id" ]] && continue
  if [[ ${#units[@]} -gt 0 && ! " ${units[*]} " == *" $unit "* ]]; then
    continue
  fi
  work=build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  git ls-files -z | xargs -0 cp --parents -t "$work"

  current=$(sed -n "${line}p" "$work/$file" | sed 's/^\s*//')
  if [[ "$current" != "$old" ]]; then
    echo "$id: line $file:$line no longer matches, row must be reviewed"
    errors=$((errors + 1))
    continue
  fi
  python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, 'w').write('\n'.join(lines))
PY

  log=$work/test.log
  if make -C "$work" "$test" >"$log" 2>&1; then
    echo "$id: SURVIVED ($test)"
    survivors=$((survivors + 1))
  elif grep -q "MUTANT-BUILD-ERROR\|%Error:.*Exiting due to" "$log" && ! grep -q "TEST FAILED\|failed" "$log"; then
    echo "$id: BUILD ERROR, no kill ($test)"
    errors=$((errors + 1))
  else
    echo "$id: killed ($test)"
    killed=$((killed + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survivors survived, $errors not run"
[[ $survivors -eq 0 && $errors -eq 0 ]]
