#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove mutant rows equivalent with eqy
# =============================================================================
# Usage: dv/mutants/equiv.sh [ID...], every row with a proof under equiv/ by
# default. A row's proofs are equiv/ID.eqy and equiv/ID_*.eqy, one per
# configuration, each naming the original tree @GOLD@ and the mutated copy
# @GATE@. A row is proved when every one of its proofs passes. A proof that
# finds a difference, errors or does not finish fails the run.
# With EQUIV_RECORD=1 a passing proof is recorded in equiv/proved.list with
# two digests, one of its inputs (the proof file, the row and every design
# file it reads) and one of the two netlists that it compares. With
# EQUIV_REUSE=1 a proof whose input digest is recorded there is reported as
# proved without running again. Otherwise the netlists are read, and a proof
# whose netlist digest is recorded is reported as proved. Any other proof
# runs. With both, a proof of recorded inputs whose netlist digest is missing
# has it read and recorded instead of running again.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
record=dv/mutants/equiv/proved.list
limit=${EQUIV_TIMEOUT:-1800}
ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(ls dv/mutants/equiv/*.eqy 2> /dev/null | xargs -n1 basename | sed 's/[_.].*$//' | sort -uV)
fi

# Mutated copy of the design files of one row
make_gate() {
  local id=$1 gate=$2 file line old new found
  mkdir -p "$gate"
  git ls-files -z rtl syn/models | xargs -0 cp --parents -t "$gate"
  IFS=$'\t' read -r _ _ file line old new _ < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  [[ -n "${file:-}" && -f "$gate/$file" ]] || return 1
  found=$(awk -v old="$old" -v want="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == old { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$gate/$file")
  [[ -n "$found" ]] || return 1
  MUTANT_NEW="$new" awk -v n="$found" '
    NR == n { indent = $0; sub(/[^ \t].*$/, "", indent); print indent ENVIRON["MUTANT_NEW"]; next }
    { print }' "$gate/$file" > "$gate/mutant.sv" && mv "$gate/mutant.sv" "$gate/$file"
}

# Verdict of one proof from its eqy log: proved, different or undecided
verdict() {
  local log=$1 status=$2
  if [[ $status -eq 0 ]] && grep -q "Successfully proved designs equivalent" "$log"; then
    echo proved
  elif grep -q "partitions not equivalent" "$log"; then
    echo different
  else
    echo undecided
  fi
}

# Digest of a proof's inputs: the proof, the row, and the files and search
# folders that it reads from the original tree
digest() {
  local proof=$1 id=$2 path
  {
    cat "$proof"
    awk -F '\t' -v id="$id" '$1 == id' "$table"
    for path in $(grep -o '@GOLD@/[^ ]*' "$proof" | sed 's#@GOLD@/##' | sort -u); do
      if [[ -d "$path" ]]; then
        find "$path" -maxdepth 1 -type f | sort | xargs cat
      else
        cat "$path"
      fi
    done
  } | sha256sum | cut -d' ' -f1
}

# Digest of the proof file and of the gold and gate netlists as its scripts
# read them. Source locations are removed, because they hold the paths of
# the tree and the line numbers of unrelated edits.
netlist_digest() {
  local proof=$1 work=$2 side
  for side in gold gate; do
    {
      awk -v section="[$side]" '/^\[/ { inside = ($0 == section); next } inside' "$work/$(basename "$proof")"
      echo "attrmap -remove src"
      echo "attrmap -modattr -remove src"
      echo "write_rtlil $work/$side.digest.il"
    } > "$work/$side.digest.ys"
    yosys -q -l "$work/$side.digest.log" -s "$work/$side.digest.ys" > /dev/null 2>&1 || return 1
  done
  cat "$proof" "$work/gold.digest.il" "$work/gate.digest.il" | sha256sum | cut -d' ' -f1
}

# Replaces the line of one proof in the record. Two runs of this script may
# record at the same time, so the update holds a lock.
record_proof() {
  mkdir -p build/equiv
  (
    flock 9
    grep -v "^$1 " "$record" > "$record.new" 2> /dev/null
    echo "$1 $2 $3" >> "$record.new"
    { grep '^#' "$record.new"; grep -v '^#' "$record.new" | sort -V; } > "$record"
    rm -f "$record.new"
  ) 9> build/equiv/record.lock
}

# The partition pass recurses deeply on a merged module
ulimit -s unlimited 2> /dev/null

status=0
for id in "${ids[@]}"; do
  work=build/equiv/$id
  rm -rf "$work"
  mkdir -p "$work"
  if ! make_gate "$id" "$work/gate"; then
    echo "$id GONE (no row or its old text is no longer in the file)"
    status=1
    continue
  fi

  proofs=$(ls dv/mutants/equiv/"$id".eqy dv/mutants/equiv/"$id"_*.eqy 2> /dev/null)
  if [[ -z "$proofs" ]]; then
    echo "$id NO PROOF under dv/mutants/equiv"
    status=1
    continue
  fi

  row=proved
  row_start=$SECONDS
  for proof in $proofs; do
    name=$(basename "$proof" .eqy)
    start=$SECONDS
    sum=$(digest "$proof" "$id")
    read -r _ recorded_sum recorded_netlists < <(awk -v n="$name" '$1 == n' "$record" 2> /dev/null)
    if [[ -n "${EQUIV_REUSE:-}" && "${recorded_sum:-}" == "$sum" && ( -z "${EQUIV_RECORD:-}" || \
      "${recorded_netlists:-unread}" != unread ) ]]; then
      echo "$id $name proved, inputs unchanged since the recorded proof ($sum)"
      continue
    fi
    sed -e "s#@GOLD@#$PWD#g" -e "s#@GATE@#$PWD/$work/gate#g" "$proof" > "$work/$name.eqy"

    # With both switches, the netlists of a recorded proof of the same inputs
    # are the ones that it compared, so they are recorded without a new run
    if [[ -n "${EQUIV_REUSE:-}" && -n "${EQUIV_RECORD:-}" && "${recorded_sum:-}" == "$sum" ]]; then
      if netlists=$(netlist_digest "$proof" "$work"); then
        record_proof "$name" "$sum" "$netlists"
        echo "$id $name proved, inputs unchanged, netlists recorded ($netlists)"
        continue
      fi
      echo "$id $name netlists not read ($work)"
    fi
    netlists=""
    if [[ -n "${EQUIV_REUSE:-}${EQUIV_RECORD:-}" ]]; then
      netlists=$(netlist_digest "$proof" "$work") || netlists=""
    fi
    if [[ -n "${EQUIV_REUSE:-}" && -n "$netlists" && "${recorded_netlists:-}" == "$netlists" ]]; then
      echo "$id $name proved, netlists unchanged since the recorded proof ($netlists, $((SECONDS - start)) s)"
      continue
    fi
    (cd "$work" && timeout "$limit" eqy -j "${EQUIV_JOBS:-1}" -f "$name.eqy" > "$name.log" 2>&1)
    result=$(verdict "$work/$name.log" $?)
    echo "$id $name $result $((SECONDS - start)) s ($work/$name.log)"
    if [[ $result == proved && -n "${EQUIV_RECORD:-}" ]]; then
      [[ -n "$netlists" ]] || echo "$id $name netlists not read, only its input digest is recorded ($work)"
      record_proof "$name" "$sum" "${netlists:-unread}"
    fi
    case $result in
      proved) ;;
      different) row=different ;;
      *) [[ $row == proved ]] && row=undecided ;;
    esac
  done

  took="$((SECONDS - row_start)) s"
  case $row in
    proved) echo "$id proved equivalent, $took" ;;
    different) echo "$id NOT EQUIVALENT, $took"; status=1 ;;
    *) echo "$id UNDECIDED, $took"; status=1 ;;
  esac
done
exit $status
