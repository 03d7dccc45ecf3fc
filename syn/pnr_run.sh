#!/usr/bin/env bash
# =============================================================================
# pnr_run.sh : layout of one unit or part through the flow
# =============================================================================

# Usage: pnr_run.sh RUN MODULE, from the repository root. MODULE is
# synthesized with PNR_PARAMS as its top parameters, hierarchically with
# PNR_HIER=1 as in its synthesis run, then placed and routed under the
# 10-bit configuration in build/pnr/RUN, and pnr_report.sh reads the flow's
# reports. The instances of the modules in PNR_BLACKBOXES are removed after
# elaboration and their pins become ports of the run (syn/pnr_evert.tcl).
set -u -o pipefail

run=$1
module=${2:-$1}
dir=$PWD/build/pnr/$run
reports=$dir/reports/asap7/$module/base
logs=$dir/logs/asap7/$module/base
timeout_s=${PNR_TIMEOUT:-10800}
max_cells=${PNR_MAX_CELLS:-70000}

flow_args=(
  -C "$FLOW_HOME"
  DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$dir"
  DY_ROOT="$PWD"
  DY_VARIANT="${PNR_VARIANT:-10b}"
  DY_UNIT="$module"
  SYNTH_HIERARCHICAL="${PNR_HIER:-0}"
)
[ -n "${PNR_UTILIZATION:-}" ] && flow_args+=(CORE_UTILIZATION="$PNR_UTILIZATION")
[ -n "${PNR_HALO:-}" ] && flow_args+=(MACRO_PLACE_HALO="$PNR_HALO")
[ -n "${PNR_PARAMS:-}" ] && flow_args+=(VERILOG_TOP_PARAMS="$PNR_PARAMS")
[ -n "${PNR_MEMORY_BITS:-}" ] && flow_args+=(SYNTH_MEMORY_MAX_BITS="$PNR_MEMORY_BITS")
[ -n "${PNR_BLACKBOXES:-}" ] && flow_args+=(SYNTH_BLACKBOXES="$PNR_BLACKBOXES" \
  SYNTH_CANONICALIZE_TCL="$PWD/syn/pnr_evert.tcl")

rm -rf "$dir"
mkdir -p "$dir"
echo "Top parameters of $module: ${PNR_PARAMS:-none}" > "$dir/flow.log"

# =============================================================================
# Flow steps
# =============================================================================

# Same Yosys stack and thread settings as synth_run.sh
status=0
seconds=0
peak_kb=0
flow() {
  (
    ulimit -s 1048576
    YOSYS_MAX_THREADS=1 /usr/bin/time -v -o "$dir/time.txt" \
      timeout "$timeout_s" make "${flow_args[@]}" "$@"
  ) >> "$dir/flow.log" 2>&1
  status=$?
  local step_s step_kb
  step_s=$(awk -F': ' '/Elapsed \(wall clock\)/ { n = split($2, t, ":"); s = 0;
    for (i = 1; i <= n; i++) s = s * 60 + t[i]; printf "%d", s }' "$dir/time.txt" 2>/dev/null)
  step_kb=$(awk -F': ' '/Maximum resident set size/ { print $2 }' "$dir/time.txt" 2>/dev/null)
  seconds=$((seconds + ${step_s:-0}))
  [ "${step_kb:-0}" -gt "$peak_kb" ] && peak_kb=$step_kb
  return $status
}

record() {
  echo "$run: flow status $status, $seconds s, peak $peak_kb kB" | tee "$dir/usage.txt"
}

stop() {
  echo "$run: $1" | tee "$dir/stop.txt"
  record
  exit 1
}

# The step that stopped the flow is the newest log, and its first error
# line is the reason given
flow_error() {
  local step error
  step=$(ls -t "$logs" 2>/dev/null | head -1)
  step=${step%%.*}
  if [ "$status" -eq 124 ]; then
    stop "stopped at the $timeout_s s limit in step ${step:-?}"
  fi
  error=$(grep -m1 -h '^\[ERROR\|^Error\|^ERROR' "$logs/$step".*log "$dir/flow.log" 2>/dev/null | head -1)
  stop "error in step ${step:-?}: ${error:-see $dir/flow.log}"
}

# Synthesis, then the cell count against what this machine can lay out
flow synth || flow_error
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ { n = $1 } END { print n }' "$reports/synth_stat.txt" 2>/dev/null)
[ -n "$cells" ] || { status=3; stop "no cell count in $reports/synth_stat.txt"; }
if [ "$cells" -gt "$max_cells" ]; then
  status=3
  stop "$cells cells after synthesis, above the $max_cells cells that one layout on this machine can take (PNR_MAX_CELLS)"
fi

# Placement, clock tree, routing and the final report
flow finish || flow_error
record

# Timing of each corner on the routed design
make "${flow_args[@]}" run RUN_SCRIPT="$PWD/syn/pnr_corners.tcl" RUN_LOG_NAME_STEM=7_corners \
  > "$dir/corners.log" 2>&1 || { status=4; stop "corner timing failed, see $dir/corners.log"; }
