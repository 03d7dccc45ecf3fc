#!/usr/bin/env bash
# =============================================================================
# pnr_report.sh : summary of one layout run from the flow's reports
# =============================================================================

# Usage: pnr_report.sh DIR RUN [MODULE]. Every figure comes from a named
# report of the run in DIR, and a missing report or an unparsed line fails
# the script. It also fails on a flow error, an unrouted net, a router
# violation, and negative setup or hold slack at either corner.
set -u -o pipefail

dir=$1
run=$2
module=${3:-$2}
reports=$dir/reports/asap7/$module/base
logs=$dir/logs/asap7/$module/base
summary=$dir/summary.txt

usage=$dir/usage.txt
corners=$reports/7_corners.rpt
finish=$reports/6_finish.rpt
final_log=$logs/6_report.log
route_log=$logs/5_2_route.log

fail() {
  printf '%-24s FAILED  %s\n' "$run" "$1" | tee "$summary"
  exit 1
}

number() {
  [[ $1 =~ ^[+-]?[0-9]+(\.[0-9]+)?([eE][+-]?[0-9]+)?$ ]]
}

# =============================================================================
# Flow status
# =============================================================================

[ -s "$usage" ] || fail "no run record $usage"
read -r status seconds peak_kb < <(sed -n \
  's/.*flow status \([0-9]*\), \([0-9?]*\) s, peak \([0-9?]*\) kB.*/\1 \2 \3/p' "$usage")
[ -n "${peak_kb:-}" ] || fail "unparsed run record $usage"
if [ "$status" -ne 0 ]; then
  reason=$(sed -n 's/^[^:]*: \(.*\)$/\1/p' "$dir/stop.txt" 2>/dev/null)
  fail "flow status $status after $seconds s, peak $peak_kb kB${reason:+, $reason}"
fi

for report in "$corners" "$finish" "$final_log" "$route_log"; do
  [ -s "$report" ] || fail "missing report $report"
done

# =============================================================================
# Figures
# =============================================================================

# Setup and hold slack per corner: worst, total and failing endpoints
corner_line() {
  awk -v corner="$1" -v check="$2" '$1 == corner && $2 == check { print $4, $7, $10; found = 1 }
    END { exit !found }' "$corners" || fail "no $1 $2 line in $corners"
}
read -r wc_setup_wns wc_setup_tns wc_setup_failing < <(corner_line WC setup)
read -r wc_hold_wns wc_hold_tns wc_hold_failing < <(corner_line WC hold)
read -r bc_setup_wns bc_setup_tns bc_setup_failing < <(corner_line BC setup)
read -r bc_hold_wns bc_hold_tns bc_hold_failing < <(corner_line BC hold)
for value in "$wc_setup_tns" "$wc_hold_tns" "$bc_setup_tns" "$bc_hold_tns" \
             "$wc_setup_failing" "$wc_hold_failing" "$bc_setup_failing" "$bc_hold_failing"; do
  number "$value" || fail "unparsed corner lines in $corners"
done
for value in "$wc_setup_wns" "$wc_hold_wns" "$bc_setup_wns" "$bc_hold_wns"; do
  [ "$value" = none ] && fail "a corner check has no timed path in $corners"
  number "$value" || fail "unparsed corner lines in $corners"
done

core_area=$(awk '/^core area / { print $3 }' "$corners")
macros=$(awk '/^macros / { print $2 }' "$corners")
unrouted=$(awk '/^unrouted nets / { print $3 }' "$corners")
routed=$(awk '/^routed / { print $2 }' "$corners")
number "$core_area" && number "$macros" || fail "no core area or macro line in $corners"
number "$unrouted" && [ -n "$routed" ] || fail "no routing lines in $corners"

# Cell area and utilization from the final report step
read -r design_area utilization < <(awk '/^Design area / { area = $3; util = $5 }
  END { if (area != "") print area, util }' "$final_log")
[ -n "${utilization:-}" ] || fail "no design area line in $final_log"

# Router violations after each iteration, and the last count
drc_steps=$(awk '/Number of violations = / { n = $NF; sub(/\.$/, "", n); printf "%s%s", sep, n; sep = " " }' \
  "$route_log")
drc=${drc_steps##* }
number "$drc" || fail "no violation count in $route_log"

# Total power of each corner, in watts
power() {
  awk -v corner="$1" '/^Corner: / { in_corner = ($2 == corner) }
    in_corner && $1 == "Total" && NF >= 5 { print $5; found = 1; exit }
    END { exit !found }' "$finish" || fail "no $1 power in $finish"
}
wc_power=$(power WC)
bc_power=$(power BC)
number "$wc_power" && number "$bc_power" || fail "unparsed power in $finish"

# =============================================================================
# Summary
# =============================================================================

misses=()
negative() {
  awk -v value="$1" 'BEGIN { exit !(value < 0) }'
}
for check in "WC setup:$wc_setup_wns:$wc_setup_tns:$wc_setup_failing" \
             "WC hold:$wc_hold_wns:$wc_hold_tns:$wc_hold_failing" \
             "BC setup:$bc_setup_wns:$bc_setup_tns:$bc_setup_failing" \
             "BC hold:$bc_hold_wns:$bc_hold_tns:$bc_hold_failing"; do
  IFS=: read -r name wns tns failing <<< "$check"
  if negative "$wns" || negative "$tns" || [ "$failing" -ne 0 ]; then
    misses+=("$name")
  fi
done
[ "$drc" -eq 0 ] || misses+=("router violations")
[ "$unrouted" -eq 0 ] && [ "$routed" = yes ] || misses+=("unrouted nets")

status=MET
[ ${#misses[@]} -eq 0 ] || status=VIOLATED

{
  printf '%-24s %-8s core %s um2, cells %s um2, utilization %s, macros %s\n' \
    "$run" "$status" "$core_area" "$design_area" "$utilization" "$macros"
  printf '  WC setup WNS %s ps TNS %s ps, hold WNS %s ps TNS %s ps, power %s W\n' \
    "$wc_setup_wns" "$wc_setup_tns" "$wc_hold_wns" "$wc_hold_tns" "$wc_power"
  printf '  BC setup WNS %s ps TNS %s ps, hold WNS %s ps TNS %s ps, power %s W\n' \
    "$bc_setup_wns" "$bc_setup_tns" "$bc_hold_wns" "$bc_hold_tns" "$bc_power"
  printf '  router violations by iteration %s, unrouted nets %s, %s s, peak %s kB\n' \
    "$drc_steps" "$unrouted" "$seconds" "$peak_kb"
  [ ${#misses[@]} -eq 0 ] || printf '  missed: %s\n' "$(IFS=,; echo "${misses[*]}" | sed 's/,/, /g')"
} > "$summary"
cat "$summary"
[ "$status" = MET ]
