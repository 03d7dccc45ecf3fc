#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each listed mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [UNIT...], MUTANT_IDS selects rows by id
# Reads dv/mutants/mutants.tsv (id, unit, file, line, old, new, tests). The
# tests column is a comma-separated list of "bench test seed" or "test seed",
# for example "unit-rdo-8b dr10 4, sweep 1, tb-8b smoke 1". The old text
# must stand on the recorded line, and a row whose text has moved fails the
# run with the lines where the text now stands. Each mutant is
# applied to a copy of the tree under build/mutants/, either its own copy or
# the shared copy in which it sits behind a switch, each bench is built once
# there, and the tests run in order until one kills. A failing test, the
# cycle watchdog included, kills the mutant. A build error or a wall-clock
# time-out is no kill. A row that survivors.list names as proved runs its eqy
# proof instead of its tests, and a waived or open survivor is reported and
# does not fail the run. MUTANT_SEARCH=FILE runs the "bench test seed" lines
# of FILE instead, to find the test of a new row. MUTANT_CHECK=1 only finds
# each row's line, to list the rows that are gone. MUTANT_PLAIN=1 gives every
# row its own copy, and MUTANT_SKIP_WAIVED=1 reports waived rows without
# running their tests.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
survivors=dv/mutants/survivors.list
units=" $* "
root=build/mutants${MUTANT_CHECK:+_check}
results=$root/results
cores=$(nproc)

# Mutant benches are built with the flags of the product's own benches, so
# the compiler cache that the test stage filled serves every generated C++
# file that the mutated line leaves unchanged. A compiler input holds one or
# two large files (TB_GROUPS), and a copy costs mostly its verilation, which
# is single-threaded. So as many rows run as there are cores.
jobs=${MUTANT_JOBS:-$cores}
build_jobs=${MUTANT_BUILD_JOBS:-2}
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

# The recorded line when it holds the old text. Taking the nearest match
# instead would put a row whose code moved on another line with the same
# text, such as the other instance of a repeated parameter list, so the
# table must follow the code.
find_line() {
  local file=$1 line=$2 old=$3
  [[ -f "$file" ]] || return 0
  awk -v old="$old" -v want="$line" '
    NR == want { text = $0; sub(/^[ \t]+/, "", text); if (text == old) print NR; exit }' "$file"
}

# Every line that holds the old text
text_lines() {
  local file=$1 old=$2
  awk -v old="$old" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == old { printf "%s%d", sep, NR; sep = " " }' "$file"
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 tests=$7
  local work=$root/$id
  local start=$SECONDS
  mkdir -p "$work"

  if [[ ! -f "$file" ]]; then
    echo "$id gone ($file no longer exists)" > "$results/$id"
    return
  fi

  local found elsewhere where
  found=$(find_line "$file" "$line" "$old")
  if [[ -z "$found" ]]; then
    elsewhere=$(text_lines "$file" "$old")
    if [[ -n "$elsewhere" ]]; then
      [[ "$elsewhere" == *" "* ]] && where="lines $elsewhere" || where="line $elsewhere"
      echo "$id moved (old text not on line $line of $file, found on $where)" > "$results/$id"
    else
      echo "$id gone (old text no longer in $file)" > "$results/$id"
    fi
    return
  fi

  if [[ -n "${MUTANT_CHECK:-}" ]]; then
    echo "$id present at $file:$found" > "$results/$id"
    return
  fi

  # A proved row runs its proof on the same line instead of its tests
  if [[ "$proved" == *" $id "* && -z "${MUTANT_SEARCH:-}" ]]; then
    if EQUIV_REUSE=1 bash dv/mutants/equiv.sh "$id" > "$root/$id.equiv.log" 2>&1; then
      echo "$id proved $((SECONDS - start)) s, eqy" > "$results/$id"
    else
      echo "$id not-proved $((SECONDS - start)) s ($root/$id.equiv.log)" > "$results/$id"
    fi
    return
  fi

  # A waived row cannot fail the run when it survives, so CI may leave its
  # tests out (MUTANT_SKIP_WAIVED=1)
  if [[ "$waived_ids" == *" $id "* && -n "${MUTANT_SKIP_WAIVED:-}" ]]; then
    echo "$id waived-not-run $((SECONDS - start)) s" > "$results/$id"
    return
  fi

  # A switched row runs on the shared copy with its switch on, any other row
  # on a copy of its own. A changed declaration reaches the model's header,
  # so such a copy misses the compiler cache on every file. Its model code is
  # compiled without optimization, which costs less than the slower test,
  # and without line coverage, which only counts and is never read from a
  # mutant run. Its C++ goes to the compiler in four files rather than one
  # per generated file, because each compile first loads a precompiled
  # header of over 100 MB.
  local tree=$work args="" flags=()
  [[ "$old" =~ ^(localparam|parameter)[[:space:]] ]] && flags=(TB_OPT_FAST=-O0 TB_COVERAGE= TB_GROUPS=4)

  # A parameter of an instance (a line inside its #( ) list) changes the
  # header in the same way
  awk -v n="$found" 'NR < n {
      sub(/\/\/.*/, ""); sub(/[ \t]+$/, "")
      if ($0 ~ /#[ \t]*\($/) inside = 1
      else if ($0 ~ /(\)[ \t]*[A-Za-z_0-9]+[ \t]*\(|;)$/) inside = 0
    }
    END { exit !inside }' "$file" && flags=(TB_OPT_FAST=-O0 TB_COVERAGE= TB_GROUPS=4)
  if [[ "$switched" == *" $id "* ]]; then
    tree=$shared
    args="+MUTANT=$((10#${id#M}))"
  else
    git ls-files -z | xargs -0 cp --parents -t "$work"
    MUTANT_NEW="$new" awk -v n="$found" '
      NR == n {
        indent = $0; sub(/[^ \t].*$/, "", indent)
        print indent ENVIRON["MUTANT_NEW"]; next
      }
      { print }' "$work/$file" > "$work/$file.mutant" && mv "$work/$file.mutant" "$work/$file"
  fi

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
    if [[ "$tree" == "$shared" ]]; then
      if [[ ! -f "$root/shared_$bench.ok" ]]; then
        echo "$id shared-copy-failed $((SECONDS - start)) s ($bench)" > "$results/$id"
        return
      fi
    elif [[ "$built" != *" $bench "* ]]; then
      if ! make -C "$work" "$target" TB_JOBS="$build_jobs" "${flags[@]}" >> "$work/build.log" 2>&1; then
        echo "$id build-error $((SECONDS - start)) s" > "$results/$id"
        return
      fi
      built+="$bench "
    fi

    # A listed known failure of the product is no kill, so the tests run
    # with the known-issues list. Any other error, the watchdog included,
    # still fails the test and kills the row.
    echo "$test $seed" > "$work/test.list"
    rm -rf "$work/logs"
    if (cd "$tree" && TEST_ARGS="$args" bash dv/scripts/run_tests.sh "$binary" "$OLDPWD/$work/test.list" \
      "$OLDPWD/$work/logs" dv/tb/known_issues.list) >> "$work/test.log" 2>&1; then
      continue
    elif grep -q "wall-clock limit" "$work"/logs/*.log; then
      outcome=timeout
    else
      outcome=killed
    fi
    break
  done
  echo "$id $outcome $((SECONDS - start)) s, $bench $test $seed" > "$results/$id"
}

# Proofs first, beside the reference builds, then the longest rows: listed
# survivors that run a whole top-level list, rows that build the top-level
# testbench, and rows of a unit testbench
rows=$(awk -F '\t' -v proved="$proved" -v listed="$waived_ids $open_ids" '
  $1 ~ /^M[0-9]+$/ {
    line[NR] = $0
    split($7, first, " ")
    bench[NR] = first[1]
  }
  END {
    for (n in line) {
      split(line[n], field, "\t")
      rank = (bench[n] ~ /^tb-/) ? 3 : 4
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

# Rows whose fault is a choice between two expressions share one copy of
# the tree, in which each sits behind its own switch (+MUTANT=number), so
# that each bench of that copy is verilated and compiled once for all of
# them. A row is switched when at least one other switched row starts on the
# same bench. Every bench of the shared copy must pass the first test that a
# row runs on it with all switches off, or its rows fail.
shared=$root/shared
switched=" "
shared_benches=" "
if [[ -z "${MUTANT_CHECK:-}${MUTANT_SEARCH:-}${MUTANT_PLAIN:-}" ]]; then
  mkdir -p "$shared"
  git ls-files -z | xargs -0 cp --parents -t "$shared"
  while IFS=$'\t' read -r rank id unit file line old new tests; do
    selected "$unit" "$id" && [[ $rank -gt 0 ]] || continue
    found=$(find_line "$file" "$line" "$old")
    [[ -n "$found" ]] && printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$found" "$old" "$new"
  done <<< "$rows" | python3 dv/mutants/switch.py "$shared" > "$root/switch.log"
  candidates=" $(awk '$2 == "switched" { printf "%s ", $1 }' "$root/switch.log")"
  firsts=$(while IFS=$'\t' read -r rank id unit file line old new tests; do
    [[ "$candidates" == *" $id "* ]] && echo "$id ${tests%% *}"
  done <<< "$rows")
  switched=" $(awk '{ bench[$1] = $2; count[$2]++ } END { for (id in bench) if (count[bench[id]] > 1) print id }' \
    <<< "$firsts" | sort -V | tr '\n' ' ')"
  shared_benches=" $(while IFS=$'\t' read -r rank id unit file line old new tests; do
    [[ "$switched" == *" $id "* ]] && tr ',' '\n' <<< "$tests" | awk 'NF == 3 { print $1 }'
  done <<< "$rows" | sort -u | tr '\n' ' ')"
  [[ "$shared_benches" == "  " ]] && shared_benches=" "
  echo "shared copy: rows$switched on benches$shared_benches"
fi

# First entry of any switched row on a bench, the check of the shared copy
first_test() {
  while IFS=$'\t' read -r rank id unit file line old new tests; do
    [[ "$switched" == *" $id "* ]] || continue
    tr ',' '\n' <<< "$tests" | awk -v b="$1" '
      NF == 3 { bench = $1 } NF == 3 && $1 == b { print $2, $3; exit }'
  done <<< "$rows" | head -1
}

# The product's own benches fill the compiler cache for the copies. A bench
# whose binary is older than any tracked file is built again first, in the
# product's build folder, as make test would build it. The shared copy's
# benches build after them. Its switch package changes the model's header,
# so they miss the cache on every file like a changed declaration, and are
# built without line coverage and with their C++ in 16 compiler inputs.
reference_pid=""
if [[ -z "${MUTANT_CHECK:-}" ]]; then
  benches=$(while IFS=$'\t' read -r rank id unit file line old new tests; do
    selected "$unit" "$id" && [[ $rank -gt 0 ]] && tr ',' '\n' <<< "$tests" | awk 'NF == 3 { print $1 }'
  done <<< "$rows" | sort -u)
  newest=$(git ls-files -z | xargs -0 ls -t 2> /dev/null | head -1)
  targets=()
  for bench in $benches; do
    read -r target binary < <(bench_build "$bench") || continue
    [[ -x "$binary" && "$binary" -nt "$newest" ]] || targets+=("$target")
  done
  (
    start=$SECONDS
    if [[ ${#targets[@]} -eq 0 ]]; then
      echo "reference builds: every bench is current"
    elif make -j"$jobs" "${targets[@]}" TB_JOBS="$build_jobs" > "$root/reference.log" 2>&1; then
      echo "reference builds ${targets[*]} took $((SECONDS - start)) s"
    else
      echo "reference builds failed, the rows build without them ($root/reference.log)"
    fi
    shared_targets=()
    for bench in $shared_benches; do
      read -r target _ < <(bench_build "$bench") && shared_targets+=("$target")
    done
    [[ ${#shared_targets[@]} -gt 0 ]] || exit 0
    start=$SECONDS
    make -C "$shared" -j"$jobs" -k "${shared_targets[@]}" TB_JOBS="$jobs" TB_COVERAGE= TB_GROUPS=16 \
      > "$root/shared.log" 2>&1
    echo "shared copy builds took $((SECONDS - start)) s"
    for bench in $shared_benches; do
      read -r _ binary < <(bench_build "$bench")
      read -r test seed < <(first_test "$bench")
      echo "$test $seed" > "$root/shared_$bench.list"
      if [[ -x "$shared/$binary" ]] && (cd "$shared" && bash dv/scripts/run_tests.sh "$binary" \
        "$OLDPWD/$root/shared_$bench.list" "$OLDPWD/$root/shared_$bench" dv/tb/known_issues.list) \
        > "$root/shared_$bench.log" 2>&1; then
        touch "$root/shared_$bench.ok"
        echo "shared copy: $bench passes $test $seed with every switch off"
      else
        echo "shared copy: $bench FAILED to build or to pass $test $seed with every switch off ($root/shared_$bench.log)"
      fi
    done
  ) &
  reference_pid=$!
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
moved=0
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
    waived-not-run)
      excused=$((excused + 1))
      echo "$id waived, tests not run (MUTANT_SKIP_WAIVED): $(grep "^$id[[:space:]]" "$survivors" | cut -f3-)"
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
    moved)
      moved=$((moved + 1))
      echo "$id MOVED $detail, the row's line must name the line that now does its job"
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
echo "mutants: $killed killed, $equivalent proved equivalent, $excused waived survivors, $unresolved open survivors, $survived unlisted survivors, $gone gone, $moved moved, $broken not run or failed"
[[ $survived -eq 0 && $gone -eq 0 && $moved -eq 0 && $broken -eq 0 ]]
