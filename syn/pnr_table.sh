#!/usr/bin/env bash
# Prints the table of a unit-by-unit layout (syn/pnr_units.sh): cells, area and utilization,
# worst setup slack and TNS at the slow (WC) and fast (BC) corners, worst hold slack at both,
# router DRC violations and unrouted nets, timed with the extracted parasitics. Reads each
# unit's pnr_summary.rpt (syn/pnr_report.tcl) and the detailed router's log. Usage:
# syn/pnr_table.sh WORK UNIT...
# A unit with a missing report or a missing line prints FAIL; so does a unit with a negative
# slack, a DRC violation or an unrouted net. Any FAIL makes the exit status 1.
set -u -o pipefail
work=$1
shift
status=0
keys=(parasitics cells area_um2 utilization_pct wns_WC_ps tns_WC_ps wns_BC_ps tns_BC_ps
  hold_WC_ps hold_BC_ps unrouted_nets)
printf '%-12s %8s %10s %6s %9s %10s %9s %10s %8s %8s %5s %8s %s\n' unit cells area_um2 util \
  wns_WC tns_WC wns_BC tns_BC hold_WC hold_BC drc unrouted result
for unit in "$@"; do
  rpt="$work/reports/asap7/dnb_unit_${unit}/base/pnr_summary.rpt"
  droute="$work/logs/asap7/dnb_unit_${unit}/base/5_2_route.log"
  if [[ ! -f "$rpt" || ! -f "$droute" ]]; then
    printf '%-12s FAIL (no layout reports)\n' "$unit"
    status=1
    continue
  fi
  declare -A val=()
  missing=0
  for k in "${keys[@]}"; do
    v=$(awk -v k="$k" '$1 == k {print $2}' "$rpt")
    [[ -n "$v" ]] || missing=1
    val[$k]=${v:-?}
  done
  # The router writes a DRC report only when violations are left; its log's last
  # "Number of violations" line is the final count.
  viol=$(grep -E 'Number of violations = [0-9]+' "$droute" | tail -n 1 | sed -E 's/.*= ([0-9]+).*/\1/')
  if [[ -z "$viol" ]]; then
    missing=1
    viol='?'
  fi
  result=pass
  if ((missing)); then
    result="FAIL (missing line)"
  else
    for k in wns_WC_ps tns_WC_ps wns_BC_ps tns_BC_ps hold_WC_ps hold_BC_ps; do
      awk -v x="${val[$k]}" 'BEGIN {exit !(x < 0)}' && result="FAIL ($k ${val[$k]})"
    done
    ((viol == 0)) || result="FAIL (drc $viol)"
    ((val[unrouted_nets] == 0)) || result="FAIL (unrouted ${val[unrouted_nets]})"
  fi
  [[ "$result" == pass ]] || status=1
  printf '%-12s %8s %10s %6s %9s %10s %9s %10s %8s %8s %5s %8s %s\n' "$unit" "${val[cells]}" \
    "${val[area_um2]}" "${val[utilization_pct]}" "${val[wns_WC_ps]}" "${val[tns_WC_ps]}" \
    "${val[wns_BC_ps]}" "${val[tns_BC_ps]}" "${val[hold_WC_ps]}" "${val[hold_BC_ps]}" "$viol" \
    "${val[unrouted_nets]}" "$result"
  unset val
done
exit $status
