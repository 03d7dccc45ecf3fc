#!/usr/bin/env bash
# =============================================================================
# pnr_run.sh : layout of one unit through the flow
# =============================================================================

# Usage: pnr_run.sh UNIT, from the repository root. The unit is synthesized,
# placed and routed under the 10-bit configuration in build/pnr/UNIT, and
# pnr_report.sh then reads the flow's reports.
set -u -o pipefail

unit=$1
dir=$PWD/build/pnr/$unit
timeout_s=${PNR_TIMEOUT:-10800}

flow_args=(
  -C "$FLOW_HOME"
  DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$dir"
  DY_ROOT="$PWD"
  DY_VARIANT="${PNR_VARIANT:-10b}"
  DY_UNIT="$unit"
)
[ -n "${PNR_UTILIZATION:-}" ] && flow_args+=(CORE_UTILIZATION="$PNR_UTILIZATION")

rm -rf "$dir"
mkdir -p "$dir"

# Same Yosys stack and thread settings as synth_run.sh
(
  ulimit -s 1048576
  YOSYS_MAX_THREADS=1 /usr/bin/time -v -o "$dir/time.txt" \
    timeout "$timeout_s" make "${flow_args[@]}" finish
) > "$dir/flow.log" 2>&1
status=$?

seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ { n = split($2, t, ":"); s = 0;
  for (i = 1; i <= n; i++) s = s * 60 + t[i]; printf "%d", s }' "$dir/time.txt" 2>/dev/null)
peak_kb=$(awk -F': ' '/Maximum resident set size/ { print $2 }' "$dir/time.txt" 2>/dev/null)
echo "$unit: flow status $status, ${seconds:-?} s, peak ${peak_kb:-?} kB" | tee "$dir/usage.txt"
[ "$status" -eq 0 ] || { echo "$unit: flow failed, see $dir/flow.log"; exit 1; }

# Timing of each corner on the routed design
make "${flow_args[@]}" run RUN_SCRIPT="$PWD/syn/pnr_corners.tcl" RUN_LOG_NAME_STEM=7_corners \
  > "$dir/corners.log" 2>&1 || { echo "$unit: corner timing failed, see $dir/corners.log"; exit 1; }
