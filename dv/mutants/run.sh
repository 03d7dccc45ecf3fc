#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each listed mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [UNIT...], MUTANT_IDS selects rows by id
# Reads dv/mutants/mutants.tsv (id, unit, file, line, old, new, target). The
# mutated line is found by its old text, nearest to the recorded line. Each
# mutant is applied to a fresh copy of the tree under build/mutants/, and its
# target is made there. A failing test, the cycle watchdog included, kills
# the mutant. A build error is no kill. Survivors named in survivors.list
# with a reason are reported and do not fail the run.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waived=dv/mutants/survivors.list
jobs=${MUTANT_JOBS:-2}
units=" $* "
results=build/mutants/results

# Mutant copies differ in one line, so most generated C++ is shared through
# the compiler cache
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=$PWD/build/mutants
  export CCACHE_NOHASHDIR=1
fi
rm -rf build/mutants
mkdir -p "$results"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local work=build/mutants/$id
  mkdir -p "$work"
  git ls-files -z | xargs -0 cp --parents -t "$work"

  # Locate the line by its text, nearest to the recorded number
  local found
  found=$(awk -v old="$old" -v want="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == old { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$work/$file")
  if [[ -z "$found" ]]; then
    echo "$id gone" > "$results/$id"
    return
  fi

  MUTANT_OLD="$old" MUTANT_NEW="$new" awk -v n="$found" '
    NR == n {
      indent = $0; sub(/[^ \t].*$/, "", indent)
      print indent ENVIRON["MUTANT_NEW"]; next
    }
    { print }' "$work/$file" > "$work/$file.mutant" && mv "$work/$file.mutant" "$work/$file"

  if make -C "$work" "$target" > "$work/test.log" 2>&1; then
    echo "$id survived" > "$results/$id"
  elif grep -q "^[0-9]* passed, [0-9]* failed" "$work/test.log"; then
    echo "$id killed" > "$results/$id"
  else
    echo "$id build-error" > "$results/$id"
  fi
}

running=0
while IFS=$'\t' read -r id unit file line old new target; do
  [[ "$id" == "id" || -z "$id" || "$id" == \#* ]] && continue
  [[ "$units" != "  " && "$units" != *" $unit "* ]] && continue
  [[ -n "${MUTANT_IDS:-}" && " $MUTANT_IDS " != *" $id "* ]] && continue
  run_one "$id" "$file" "$line" "$old" "$new" "$target" < /dev/null &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done < "$table"
wait

killed=0
survived=0
excused=0
broken=0
for result in "$results"/*; do
  [[ -e "$result" ]] || continue
  read -r id outcome < "$result"
  case "$outcome" in
    killed) killed=$((killed + 1)) ;;
    survived)
      if grep -q "^$id[[:space:]]" "$waived" 2>/dev/null; then
        excused=$((excused + 1))
        echo "$id survived, listed: $(grep "^$id[[:space:]]" "$waived" | cut -f2-)"
      else
        survived=$((survived + 1))
        echo "$id SURVIVED (build/mutants/$id/test.log)"
      fi
      ;;
    *)
      broken=$((broken + 1))
      echo "$id $outcome"
      ;;
  esac
done

echo "mutants: $killed killed, $excused listed survivors, $survived unlisted survivors, $broken not run"
[[ $survived -eq 0 && $broken -eq 0 ]]
