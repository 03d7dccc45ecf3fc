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
# wall-clock time-out is no kill. A row that survivors.list names as proved
# runs its eqy proof instead of its tests, and a waived or open survivor is
# reported and does not fail the run. MUTANT_SEARCH=FILE runs the "bench test seed"
# lines of FILE instead, to find the test of a new row. MUTANT_CHECK=1 only
# finds each row's line, to list the rows that are gone.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
survivors=dv/mutants/survivors.list
units=" $* "
root=build/mutants${MUTANT_CHECK:+_check}
results=$root/results
cores=$(nproc)

# Mutant benches are compiled without optimization, which costs little on
# their short tests. Each generated C++ file is compiled on its own
# (--output-groups 0), so the compiler cache serves every file of a copy that
# the mutated line leaves unchanged, and a copy costs mostly its verilation,
# which is single-threaded. So as many rows run as there are cores.
jobs=${MUTANT_JOBS:-$cores}
build_jobs=${MUTANT_BUILD_JOBS:-2}
build_opt=${MUTANT_OPT:--O0}
tb_flags="$(make -s --no-print-directory --eval='mutant-flags: ; $(info $(value TB_FLAGS))' mutant-flags) --output-groups 0"
max_waived=2

# Mutant copies differ in one line, so most generated C++ is shared through
# the compiler cache. The precompiled header of a copy is seconds old when
# its files compile, and ccache would miss on about half of them unless told
# to skip its check of include file times.
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
rm -rf "$root"
mkdir -p "$results"

# Survivors accepted by proof or by waiver
kind_ids() {
  echo " $(awk -F '\t' -v kind="$1" '$2 == kind { printf "%s ", $1 }' "$survivors" 2> /dev/null)"
}
proved=$(kind_ids proved)
waived_ids=$(kind_ids waived)
open_ids=$(kind_ids open)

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

  # A proved row runs its proof on the same line instead of its tests
  if [[ "$proved" == *" $id "* && -z "${MUTANT_SEARCH:-}" ]]; then
    rm -rf "$work"
    if bash dv/mutants/equiv.sh "$id" > "$root/$id.equiv.log" 2>&1; then
      echo "$id proved $((SECONDS - start)) s, eqy" > "$results/$id"
    else
      echo "$id not-proved $((SECONDS - start)) s ($root/$id.equiv.log)" > "$results/$id"
    fi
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
      if ! make -C "$work" "$target" TB_JOBS="$build_jobs" TB_OPT="$build_opt" TB_FLAGS="$tb_flags" TB_COVERAGE= \
        >> "$work/build.log" 2>&1; then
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

# Proofs first, beside the reference builds, then the longest rows: listed
# survivors that run a whole top-level list, a top-level bench that only one
# row builds and so builds without the cache, the other top-level rows, and
# unit rows
rows=$(awk -F '\t' -v proved="$proved" -v listed="$waived_ids $open_ids" '
  $1 ~ /^M[0-9]+$/ {
    line[NR] = $0
    split($7, first, " ")
    bench[NR] = first[1]
    if (!index(proved, " " $1 " ")) count[first[1]]++
  }
  END {
    for (n in line) {
      split(line[n], field, "\t")
      rank = (bench[n] ~ /^tb-/) ? (count[bench[n]] > 1 ? 3 : 2) : 4
      if (index(listed, " " field[1] " ") && field[7] ~ /tb-/) rank = 1
      if (index(proved, " " field[1] " ") && ENVIRON["MUTANT_SEARCH"] == "") rank = 0
      printf "%d\t%d\t%s\n", rank, n, line[n]
    }
  }' "$table" | sort -n -k1,1 -k2,2 | cut -f1,3-)

waived_count=$(wc -w <<< "$waived_ids")

selected() {
  [[ "$units" != "  " && "$units" != *" $1 "* ]] && return 1
  [[ -n "${MUTANT_IDS:-}" && " $MUTANT_IDS " != *" $2 "* ]] && return 1
  return 0
}

# Reference builds of the original tree fill the compiler cache for the
# copies. A bench gets one when the first tries of two or more selected rows
# build it, because a single row gains nothing from it.
reference_pid=""
if [[ -z "${MUTANT_CHECK:-}" ]]; then
  benches=$(while IFS=$'\t' read -r rank id unit file line old new tests; do
    selected "$unit" "$id" && [[ $rank -gt 0 ]] && echo "${tests%% *}"
  done <<< "$rows" | sort | uniq -c | awk '$1 >= 2 { print $2 }')
  targets=()
  for bench in $benches; do
    read -r target _ < <(bench_build "$bench") && targets+=("$target")
  done
  if [[ ${#targets[@]} -gt 0 ]]; then
    reference=$root/reference
    (
      start=$SECONDS
      mkdir -p "$reference"
      git ls-files -z | xargs -0 cp --parents -t "$reference"
      if make -C "$reference" -j"$jobs" "${targets[@]}" TB_JOBS="$build_jobs" TB_OPT="$build_opt" TB_COVERAGE= \
        TB_FLAGS="$tb_flags" > "$root/reference.log" 2>&1; then
        echo "reference builds ${targets[*]} took $((SECONDS - start)) s"
      else
        echo "reference builds failed, the rows build without them ($root/reference.log)"
      fi
      rm -rf "$reference"
    ) &
    reference_pid=$!
  fi
fi

# The reference builds hold one slot until the first row that needs them
running=0
[[ -n "$reference_pid" ]] && running=1
while IFS=$'\t' read -r rank id unit file line old new tests; do
  selected "$unit" "$id" || continue
  if [[ $rank -gt 0 && -n "$reference_pid" ]]; then
    if kill -0 "$reference_pid" 2> /dev/null; then
      wait "$reference_pid"
      running=$((running - 1))
    fi
    reference_pid=""
  fi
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
unresolved=0
equivalent=0
gone=0
broken=0
for result in $(ls "$results" | sort -V); do
  read -r id outcome detail < "$results/$result"
  case "$outcome" in
    killed)
      killed=$((killed + 1))
      echo "$id killed ($detail)"
      ;;
    proved)
      equivalent=$((equivalent + 1))
      echo "$id proved equivalent ($detail)"
      ;;
    survived)
      if [[ "$waived_ids" == *" $id "* ]]; then
        excused=$((excused + 1))
        echo "$id survived ($detail), waived: $(grep "^$id[[:space:]]" "$survivors" | cut -f3-)"
      elif [[ "$open_ids" == *" $id "* ]]; then
        unresolved=$((unresolved + 1))
        echo "$id survived ($detail), open: $(grep "^$id[[:space:]]" "$survivors" | cut -f3-)"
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

if [[ $waived_count -gt $max_waived ]]; then
  echo "survivors.list waives $waived_count rows, at most $max_waived may be waived"
  broken=$((broken + 1))
fi
echo "mutants: $killed killed, $equivalent proved equivalent, $excused waived survivors, $unresolved open survivors, $survived unlisted survivors, $gone gone, $broken not run or failed"
[[ $survived -eq 0 && $gone -eq 0 && $broken -eq 0 ]]
