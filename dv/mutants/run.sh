#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each listed mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [UNIT...], MUTANT_IDS selects rows by id
# Reads dv/mutants/mutants.tsv (id, unit, file, line, old, new, tests). The
# tests column is a comma-separated list of "bench test seed" or "test seed",
# for example "unit-rdo-8b dr10 4, sweep 1, tb-8b smoke 1". The mutated line
# is found by its old text, nearest to the recorded line. Each mutant is
# applied to a fresh copy of the tree under build/mutants/, each bench is
# built once there, and the tests run in order until one kills. A failing
# test, the cycle watchdog included, kills the mutant. A build error or a
# wall-clock time-out is no kill. Survivors named in survivors.list with a
# reason are reported and do not fail the run. MUTANT_SEARCH=FILE runs the
# "bench test seed" lines of FILE instead, to find the test of a new row.
# MUTANT_CHECK=1 only finds each row's line, to list the rows that are gone.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waived=dv/mutants/survivors.list
units=" $* "
root=build/mutants${MUTANT_CHECK:+_check}
results=$root/results
cores=$(nproc)

# Two compile threads per mutant, so a 2-core machine runs one at a time.
# Mutant benches are compiled without optimization, which halves their
# compile time and costs little on one short test.
jobs=${MUTANT_JOBS:-$(((cores + 1) / 2))}
build_jobs=${MUTANT_BUILD_JOBS:-2}
build_opt=${MUTANT_OPT:--O0}

# Mutant copies differ in one line, so most generated C++ is shared through
# the compiler cache
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
fi
rm -rf "$root"
mkdir -p "$results"

# Build target and binary of a bench name
bench_build() {
  case "$1" in
    tb-*) echo "tb-build-${1#tb-} build/tb/tb_${1#tb-}/dy_tb_${1#tb-}" ;;
    unit-*-*)
      local rest=${1#unit-}
      echo "unit-build-$rest build/tb/unit_${rest%-*}_${rest##*-}/dy_unit_${rest%-*}_${rest##*-}"
      ;;
    *) return 1 ;;
  esac
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 tests=$7
  local work=$root/$id
  local start=$SECONDS
  mkdir -p "$work"
  git ls-files -z | xargs -0 cp --parents -t "$work"

  if [[ ! -f "$work/$file" ]]; then
    echo "$id gone ($file no longer exists)" > "$results/$id"
    return
  fi

  # Locate the line by its text, nearest to the recorded number
  local found
  found=$(awk -v old="$old" -v want="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == old { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$work/$file")
  if [[ -z "$found" ]]; then
    echo "$id gone (old text no longer in $file)" > "$results/$id"
    return
  fi

  if [[ -n "${MUTANT_CHECK:-}" ]]; then
    echo "$id present at $file:$found" > "$results/$id"
    return
  fi

  MUTANT_NEW="$new" awk -v n="$found" '
    NR == n {
      indent = $0; sub(/[^ \t].*$/, "", indent)
      print indent ENVIRON["MUTANT_NEW"]; next
    }
    { print }' "$work/$file" > "$work/$file.mutant" && mv "$work/$file.mutant" "$work/$file"

  # The row's tests, tried in order until one kills. An entry of two words
  # runs on the bench of the entry before it.
  local tries=() entry words last_bench=""
  IFS=',' read -ra words <<< "$tests"
  for entry in "${words[@]}"; do
    read -ra entry <<< "$entry"
    if [[ ${#entry[@]} -eq 3 ]]; then
      last_bench=${entry[0]}
      tries+=("${entry[*]}")
    elif [[ ${#entry[@]} -eq 2 && -n "$last_bench" ]]; then
      tries+=("$last_bench ${entry[*]}")
    else
      echo "$id unparsed (tests $tests)" > "$results/$id"
      return
    fi
  done
  if [[ -n "${MUTANT_SEARCH:-}" ]]; then
    mapfile -t tries < <(awk -v u="$unit" '$1 ~ /^tb-/ || $1 ~ "^unit-" u "-"' "$MUTANT_SEARCH" | grep -v '^#')
  fi

  local bench test seed target binary built=" " outcome=survived
  for entry in "${tries[@]}"; do
    read -r bench test seed <<< "$entry"
    if ! read -r target binary < <(bench_build "$bench"); then
      echo "$id unparsed (bench $bench)" > "$results/$id"
      return
    fi
    if [[ "$built" != *" $bench "* ]]; then
      if ! make -C "$work" "$target" TB_JOBS="$build_jobs" TB_OPT="$build_opt" >> "$work/build.log" 2>&1; then
        echo "$id build-error $((SECONDS - start)) s" > "$results/$id"
        return
      fi
      built+="$bench "
    fi

    echo "$test $seed" > "$work/test.list"
    rm -rf "$work/build/mutant_logs"
    if (cd "$work" && bash dv/scripts/run_tests.sh "$binary" test.list build/mutant_logs) >> "$work/test.log" 2>&1; then
      continue
    elif grep -q "wall-clock limit" "$work"/build/mutant_logs/*.log; then
      outcome=timeout
    else
      outcome=killed
    fi
    break
  done
  echo "$id $outcome $((SECONDS - start)) s, $bench $test $seed" > "$results/$id"
}

# Top-level rows first, because their builds are the longest
rows=$(awk -F '\t' '$1 ~ /^M[0-9]+$/ { print ($7 ~ /^tb-/ ? 0 : 1) "\t" $0 }' "$table" | sort -s -k1,1 | cut -f2-)

running=0
while IFS=$'\t' read -r id unit file line old new tests; do
  [[ "$units" != "  " && "$units" != *" $unit "* ]] && continue
  [[ -n "${MUTANT_IDS:-}" && " $MUTANT_IDS " != *" $id "* ]] && continue
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$tests" < /dev/null &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done <<< "$rows"
wait

# =============================================================================
# Summary
# =============================================================================

killed=0
survived=0
excused=0
gone=0
broken=0
for result in $(ls "$results" | sort -V); do
  read -r id outcome detail < "$results/$result"
  case "$outcome" in
    killed)
      killed=$((killed + 1))
      echo "$id killed ($detail)"
      ;;
    survived)
      if grep -q "^$id[[:space:]]" "$waived" 2> /dev/null; then
        excused=$((excused + 1))
        echo "$id survived ($detail), listed: $(grep "^$id[[:space:]]" "$waived" | cut -f2-)"
      else
        survived=$((survived + 1))
        echo "$id SURVIVED ($detail, $root/$id/test.log)"
      fi
      ;;
    gone)
      gone=$((gone + 1))
      echo "$id GONE $detail, the row must be replaced by a new draw"
      ;;
    present)
      echo "$id present ($detail)"
      ;;
    *)
      broken=$((broken + 1))
      echo "$id ${outcome^^} $detail ($root/$id)"
      ;;
  esac
done

echo "mutants: $killed killed, $excused listed survivors, $survived unlisted survivors, $gone gone, $broken not run"
[[ $survived -eq 0 && $gone -eq 0 && $broken -eq 0 ]]
