#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run a test list on a built testbench
# =============================================================================
# Usage: run_tests.sh BINARY LIST LOG_DIR [KNOWN_ISSUES], TEST_JOBS runs
# that many tests at a time, and TEST_ARGS adds plusargs to every test
# A list line is "test seed", followed by "init:N" to start the simulator's
# random register contents from seed N rather than the test seed, and by
# "xfail:TEXT" for a test that must exit non-zero and print TEXT. KNOWN_ISSUES
# lines are "binary-name test seed signature reason", with "~" for a space in
# the signature, and the seed is the test seed of the list line whatever its
# init seed. A failing run is counted as a known issue only when its binary,
# test and seed match a line, it ended with its own failed verdict, and it
# printed at least one error line, every one of which holds the signature of
# a matching line. A new failure in the same test therefore still fails the
# run, and so do a crash, the wall-clock limit and the cycle watchdog, whose
# lines never match a signature.
set -uo pipefail

binary="$1"
list="$2"
log_dir="$3"
known="${4:-}"
limit="${TEST_TIMEOUT:-600}"
name="$(basename "$binary")"

# Error lines of a log, less the test's closing verdict and its stop
error_lines() {
  local test="$1" log="$2"
  grep -E "^ERROR|%Error|%Fatal|Assertion failed|TEST FAILED|wall-clock limit" "$log" \
    | grep -v -e "Verilog \$stop" -e "Verilog \$finish" \
    | grep -v -E "%Fatal: .*: test $test failed\$"
}

# Succeeds for a listed failure of this test and seed that ended on its own
# failed verdict, with every error line holding a listed signature
known_failure() {
  local test="$1" seed="$2" status="$3" log="$4" signatures errors
  signatures="$(awk -v n="$name" -v t="$test" -v s="$seed" \
    '$1 == n && $2 == t && $3 == s { gsub("~", " ", $4); print $4 }' "$known")"
  [[ -z "$signatures" ]] && return 1

  # Time-out, crash or watchdog
  [[ $status -eq 0 || $status -eq 124 ]] && return 1
  grep -q "^TEST $test FAILED: [0-9]* errors" "$log" || return 1
  grep -q -E "%Fatal: .*: test $test failed\$" "$log" || return 1

  # Every error line holds a signature, and there is at least one
  errors="$(error_lines "$test" "$log")"
  [[ -z "$errors" ]] && return 1
  ! grep -v -F "$signatures" <<< "$errors" | grep -q .
}

mkdir -p "$log_dir"
results=$(mktemp -d)
trap 'rm -rf "$results"' EXIT

# Runs one test and leaves its verdict line in the results folder
run_one() {
  local index=$1 test=$2 seed=$3 init=$4 expect=$5
  local run="${test}_${seed}${init:+_init$init}"
  local log="$log_dir/$run.log" start=$SECONDS status result took
  rm -f "$log_dir/$run.known"
  timeout "$limit" "$binary" "+TEST=$test" "+SEED=$seed" "+verilator+seed+${init:-$seed}" \
    "+verilator+rand+reset+2" "+verilator+coverage+file+$log_dir/$run.dat" ${TEST_ARGS:-} \
    > "$log" 2>&1
  status=$?
  took="$((SECONDS - start)) s"
  if [[ "$expect" == xfail:* ]]; then
    if [[ $status -ne 0 ]] && grep -qF "${expect#xfail:}" "$log"; then
      result=pass
    else
      result=fail
    fi
  elif [[ $status -eq 0 ]] && grep -q "^TEST $test PASSED" "$log"; then
    result=pass
  else
    result=fail
  fi
  [[ $status -eq 124 ]] && echo "$name $test seed $seed: wall-clock limit of ${limit}s" >> "$log"

  local shown="$seed${init:+ init $init}"
  if [[ $result == pass ]]; then
    echo "PASS  $name $test $shown $took"
  elif [[ -n "$known" ]] && known_failure "$test" "$seed" "$status" "$log"; then
    echo "KNOWN $name $test $shown $took ($log)"
    touch "$log_dir/$run.known"
  else
    echo "FAIL  $name $test $shown $took ($log)"
  fi > "$results/$index"
}

# TEST_JOBS tests run at a time, and verdicts are printed in list order
jobs=${TEST_JOBS:-1}
index=0
running=0
while read -r test seed options; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  init=""
  [[ "$options" =~ (^| )init:([0-9]+) ]] && init=${BASH_REMATCH[2]}
  expect=""
  [[ "$options" == *xfail:* ]] && expect="xfail:${options#*xfail:}"
  index=$((index + 1))
  run_one "$index" "$test" "$seed" "$init" "$expect" < /dev/null &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done < "$list"
wait

passed=0
failed=0
known_failed=0
for ((i = 1; i <= index; i++)); do
  if [[ ! -s "$results/$i" ]]; then
    echo "FAIL  $name test $i of $list left no verdict"
    failed=$((failed + 1))
    continue
  fi
  cat "$results/$i"
  case "$(cut -c1-5 "$results/$i")" in
    "PASS ") passed=$((passed + 1)) ;;
    "KNOWN") known_failed=$((known_failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "$name: $known_failed known issues"
echo "$passed passed, $((failed + known_failed)) failed"
[[ $failed -eq 0 ]]
