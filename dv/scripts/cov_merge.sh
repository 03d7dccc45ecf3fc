#!/usr/bin/env bash
# =============================================================================
# cov_merge.sh : merge the coverage files of test lists
# =============================================================================
# Usage: cov_merge.sh MERGED [BINARY LIST LOG_DIR]...
# Every "test seed" line of a list must have left LOG_DIR/test_seed.dat
# (test_seed_initN.dat with init:N) after its binary was built, or the merge
# fails. A test that stopped as a listed known issue (run_tests.sh leaves
# test_seed.known) writes no coverage file, so it is named and left out.
set -uo pipefail

merged="$1"
shift
files=()
missing=0
while [[ $# -ge 3 ]]; do
  binary="$1" list="$2" log_dir="$3"
  shift 3
  while read -r test seed options; do
    [[ -z "$test" || "$test" == \#* ]] && continue
    init=$(grep -o 'init:[0-9]*' <<< "$options")
    file="$log_dir/${test}_${seed}${init:+_init${init#init:}}.dat"
    if [[ ! -s "$file" || ! "$file" -nt "$binary" ]]; then
      if [[ -f "${file%.dat}.known" && "${file%.dat}.known" -nt "$binary" ]]; then
        echo "note: ${file%.dat} failed as a known issue, its coverage is not counted"
        continue
      fi
      echo "ERROR: $file is missing or older than $binary"
      missing=$((missing + 1))
    fi
    files+=("$file")
  done < "$list"
done
if [[ $# -ne 0 || ${#files[@]} -eq 0 ]]; then
  echo "ERROR: arguments must come in threes of binary, list and log folder"
  exit 1
fi
[[ $missing -eq 0 ]] || exit 1
verilator_coverage --write "$merged" "${files[@]}"
