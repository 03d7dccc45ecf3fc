#!/usr/bin/env bash
# =============================================================================
# synth_run.sh : one flow synthesis and its timing report
# =============================================================================

# Usage: synth_run.sh RUN MODULE SCOPE, from the repository root. RUN names
# the work folder, MODULE is synthesized with SYNTH_PARAMS as its top
# parameters, and SCOPE is the instance path of the units in the netlist.
# SYNTH_DIR is the folder of the variant's runs.
set -u -o pipefail

run=$1
module=$2
scope=${3:-}
dir=${SYNTH_DIR:-build/synth}/$run
[[ $dir = /* ]] || dir=$PWD/$dir
results=$dir/results/asap7/$module/base
summary=$dir/summary.txt

# =============================================================================
# Flow settings
# =============================================================================

timeout_s=${SYNTH_TIMEOUT:-2400}
memory_kb=${SYNTH_MEMORY:-12000000}
flow_args=(
  -C "$FLOW_HOME"
  DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$dir"
  DY_ROOT="$PWD"
  DY_VARIANT="${SYNTH_VARIANT:-10b}"
  DY_UNIT="$module"
  SYNTH_HIERARCHICAL="${SYNTH_HIER:-0}"
)
[ -n "${SYNTH_PARAMS:-}" ] && flow_args+=(VERILOG_TOP_PARAMS="$SYNTH_PARAMS")
[ -n "${SYNTH_MEMORY_BITS:-}" ] && flow_args+=(SYNTH_MEMORY_MAX_BITS="$SYNTH_MEMORY_BITS")
[ -n "${SYNTH_BLACKBOX_LIST:-}" ] && flow_args+=(SYNTH_BLACKBOXES="$SYNTH_BLACKBOX_LIST")

# The flow's database step needs a LEF view of every black box, so a run
# with black boxes stops at the netlist, which is all that is timed here
target=synth
[ -n "${SYNTH_BLACKBOX_LIST:-}" ] && target=$results/1_2_yosys.v

fail() {
  printf '%-24s FAILED  %s\n' "$run" "$1" | tee "$summary"
  exit 1
}

# =============================================================================
# Synthesis
# =============================================================================

rm -rf "$dir"
mkdir -p "$dir"
echo "Top parameters of $module: ${SYNTH_PARAMS:-none}" > "$dir/flow.log"

# Yosys worker threads overflow their stacks in opt_clean on this design, so
# Yosys runs on one thread with a 1 GB stack. The virtual memory limit keeps
# one run within its share of the machine.
(
  ulimit -s 1048576
  ulimit -v "$memory_kb"
  YOSYS_MAX_THREADS=1 /usr/bin/time -v -o "$dir/time.txt" \
    timeout "$timeout_s" make "${flow_args[@]}" "$target"
) >> "$dir/flow.log" 2>&1
status=$?

seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ { n = split($2, t, ":"); s = 0;
  for (i = 1; i <= n; i++) s = s * 60 + t[i]; printf "%d", s }' "$dir/time.txt" 2>/dev/null)
peak_kb=$(awk -F': ' '/Maximum resident set size/ { print $2 }' "$dir/time.txt" 2>/dev/null)
usage="${seconds:-?} s, peak ${peak_kb:-?} kB"

if [ "$status" -eq 124 ]; then
  fail "stopped at $timeout_s s ($usage)"
elif grep -q "std::bad_alloc\|Out of memory\|Cannot allocate memory" "$dir/flow.log"; then
  fail "out of memory under the $memory_kb kB limit ($usage)"
elif [ "$status" -ne 0 ] || [ ! -s "$results/1_2_yosys.v" ]; then
  fail "flow error $status ($usage), see $dir/flow.log"
fi

# A black box takes the ports of its module's default parameters, and the
# elaboration cuts a wider connection to them without an error
if grep -q "Resizing cell port" "$dir/flow.log"; then
  fail "cell ports cut to the width of their module ($usage), see $dir/flow.log"
fi

# =============================================================================
# Timing
# =============================================================================

libs=$(make -s "${flow_args[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
[ -n "$libs" ] || fail "no Liberty files from the flow"

STA_LIBS=$libs STA_NETLIST=$results/1_2_yosys.v STA_TOP=$module STA_SCOPE=$scope \
  STA_SDC=$PWD/syn/constraint.sdc \
  timeout "$timeout_s" sta -no_splash -exit syn/sta.tcl > "$dir/sta.rpt" 2>&1 \
  || fail "timing report error, see $dir/sta.rpt"

# =============================================================================
# Summary
# =============================================================================

awk -v run="$run" -v usage="$usage" '
  /^Cells /  { cells = $2 }
  /^Area /   { area = $2 }
  /^Flops /  { flops = $2 }
  /^Macros / { macros = $2 }
  /^worst slack max/ { wns = $4 }
  /^tns max/ { tns = $3 }
  /^Path / && paths < 3 { line[++paths] = $0 }
  END {
    if (cells == "" || wns == "" || paths == 0) { print run " FAILED  incomplete timing report"; exit 1 }
    status = (wns < 0) ? "VIOLATED" : "MET"
    printf "%-24s %-8s cells %s, area %s um2, flops %s, macros %s, WNS %s ps, TNS %s ps (%s)\n",
      run, status, cells, area, flops, macros, wns, tns, usage
    for (i = 1; i <= paths; i++) print "  " line[i]
  }' "$dir/sta.rpt" > "$summary" || { cat "$summary"; exit 1; }
cat "$summary"
! grep -q VIOLATED "$summary"
