#!/usr/bin/env bash
# =============================================================================
# pnr_report.sh : summary of one layout run from the flow's reports
# =============================================================================

# Usage: pnr_report.sh DIR UNIT. Every figure comes from a named report of
# the run in DIR, and a missing report or line fails the script. It also
# fails on negative setup or hold slack at either corner or on a DRC error.
set -u -o pipefail

dir=$1
unit=$2
reports=$dir/reports/asap7/$unit/base
logs=$dir/logs/asap7/$unit/base
summary=$dir/summary.txt

corners=$reports/7_corners.rpt
finish=$reports/6_finish.rpt
final_log=$logs/6_report.log
route_log=$logs/5_2_route.log

fail() {
  printf '%-12s FAILED  %s\n' "$unit" "$1" | tee "$summary"
  exit 1
}

for report in "$corners" "$finish" "$final_log" "$route_log"; do
  [ -s "$report" ] || fail "missing report $report"
done

# =============================================================================
# Figures
# =============================================================================

# Setup and hold slack per corner, core area and macros
corner_line() {
  awk -v corner="$1" -v check="$2" '$1 == corner && $2 == check { print $4, $7, $10; found = 1 }
    END { exit !found }' "$corners" || fail "no $1 $2 line in $corners"
}
read -r wc_setup_wns wc_setup_tns wc_setup_failing < <(corner_line WC setup)
read -r wc_hold_wns wc_hold_tns wc_hold_failing < <(corner_line WC hold)
read -r bc_setup_wns bc_setup_tns bc_setup_failing < <(corner_line BC setup)
read -r bc_hold_wns bc_hold_tns bc_hold_failing < <(corner_line BC hold)
[ -n "${bc_hold_failing:-}" ] || fail "unparsed corner lines in $corners"

core_area=$(awk '/^core area / { print $3 }' "$corners")
macros=$(awk '/^macros / { print $2 }' "$corners")
[ -n "$core_area" ] && [ -n "$macros" ] || fail "no core area or macro line in $corners"

# Cell area and utilization from the final report step
read -r design_area utilization < <(awk '/^Design area / { area = $3; util = $5 }
  END { if (area != "") print area, util }' "$final_log")
[ -n "${utilization:-}" ] || fail "no design area line in $final_log"

# Router violations after the last iteration
drc=$(awk '/Number of violations = / { n = $NF } END { sub(/\.$/, "", n); print n }' "$route_log")
[ -n "$drc" ] || fail "no violation count in $route_log"

# Total power of each corner, in watts
power() {
  awk -v corner="$1" '/^Corner: / { in_corner = ($2 == corner) }
    in_corner && $1 == "Total" && NF >= 5 { print $5; found = 1; exit }
    END { exit !found }' "$finish" || fail "no $1 power in $finish"
}
wc_power=$(power WC)
bc_power=$(power BC)
[ -n "$wc_power" ] && [ -n "$bc_power" ] || fail "unparsed power in $finish"

# =============================================================================
# Summary
# =============================================================================

status=MET
for slack in "$wc_setup_wns" "$wc_hold_wns" "$bc_setup_wns" "$bc_hold_wns"; do
  [ "$slack" = none ] && continue
  awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }' && status=VIOLATED
done
[ "$drc" -eq 0 ] || status=VIOLATED

{
  printf '%-12s %-8s core %s um2, cells %s um2, utilization %s, macros %s, DRC %s\n' \
    "$unit" "$status" "$core_area" "$design_area" "$utilization" "$macros" "$drc"
  printf '  WC setup WNS %s ps TNS %s ps, hold WNS %s ps TNS %s ps, power %s W\n' \
    "$wc_setup_wns" "$wc_setup_tns" "$wc_hold_wns" "$wc_hold_tns" "$wc_power"
  printf '  BC setup WNS %s ps TNS %s ps, hold WNS %s ps TNS %s ps, power %s W\n' \
    "$bc_setup_wns" "$bc_setup_tns" "$bc_hold_wns" "$bc_hold_tns" "$bc_power"
} > "$summary"
cat "$summary"
[ "$status" = MET ]
