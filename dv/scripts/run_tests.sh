#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run a test list on a built testbench
# =============================================================================
# Usage: run_tests.sh BINARY LIST LOG_DIR [KNOWN_ISSUES], TEST_JOBS runs
# that many tests at a time, and TEST_ARGS adds plusargs to every test
# A list line is "test seed", followed by "init:N" to start the simulator's
# random register contents from seed N rather than the test seed, and by
# "xfail:TEXT" for a test that must exit non-zero and print TEXT. KNOWN_ISSUES lines are
# "binary-name test signature reason", test "*" for every test of that
# binary, "~" for a space in the signature. A failing test is counted as a
# known issue only when every error line of its log holds the signature of a
# matching line, so a new failure in the same test still fails the run.
set -uo pipefail

binary="$1"
list="$2"
log_dir="$3"
known="${4:-}"
limit="${TEST_TIMEOUT:-600}"
name="$(basename "$binary")"

# Succeeds when every error line of the log matches a known signature
known_failure() {
  local test="$1" log="$2" signatures
  signatures="$(awk -v n="$name" -v t="$test" '$1 == n && ($2 == t || $2 == "*") { gsub("~", " ", $3); print $3 }' "$known")"
  [[ -z "$signatures" ]] && return 1
  ! grep -E "^ERROR|%Error|Assertion failed" "$log" \
    | grep -v -e "Verilog \$stop" -e "Verilog \$finish" -e "%Fatal" \
    | grep -v -F "$signatures" | grep -q .
}

mkdir -p "$log_dir"
results=$(mktemp -d)
trap 'rm -rf "$results"' EXIT

# Runs one test and leaves its verdict line in the results folder
run_one() {
  local index=$1 test=$2 seed=$3 init=$4 expect=$5
  local run="${test}_${seed}${init:+_init$init}"
  local log="$log_dir/$run.log" start=$SECONDS status result took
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

  seed+="${init:+ init $init}"
  rm -f "$log_dir/$run.known"
  if [[ $result == pass ]]; then
    echo "PASS  $name $test $seed $took"
  elif [[ -n "$known" ]] && known_failure "$test" "$log"; then
    echo "KNOWN $name $test $seed $took ($log)"
    touch "$log_dir/$run.known"
  else
    echo "FAIL  $name $test $seed $took ($log)"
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
