#!/usr/bin/env bash
# Layout of one configuration unit by unit with the stock ORFS flow (called by syn/synth.mk:
# make pnr CONFIG=rfctl, make pnr-report). Usage:
#   syn/pnr_units.sh [--report-only] CONFIG BUILD JOBS UNIT=INSTANCE...
# Each unit is cut out of the elaborated configuration and synthesized by syn/synth_units.sh
# (same config, same SDC in unit mode, same work folder), then the flow runs floorplan,
# placement, clock-tree synthesis, global and detailed routing and the final report on it
# (targets route and the final report log; no GDS is written). syn/pnr_report.tcl then times
# the routed design (6_final.odb) with its extracted parasitics (6_final.spef) under
# syn/dnb_d2d.sdc and writes pnr_summary.rpt (per-corner setup and hold slack, unrouted nets),
# and syn/pnr_table.sh prints the table of every unit. Units run one after the other: a layout of
# tens of thousands of ASAP7 cells takes several GB and about an hour.
# --report-only: no synthesis and no layout step; syn/pnr_report.tcl runs again on every unit
# that has a routed design and its parasitics in BUILD (6_final.odb, 6_final.spef), under the
# repository's syn/dnb_d2d.sdc as it is now, and the table follows.
# A unit whose flow fails, or whose reports are missing, fails the script (exit 1).
set -u -o pipefail

report_only=0
if [[ "${1:-}" == --report-only ]]; then
  report_only=1
  shift
fi

config=$1
build=$(realpath -m "$2")
jobs=$3
shift 3
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the ORFS flow folder}"
work="$build/synth/${config}_units"

status=0
units=()
for spec in "$@"; do
  unit=${spec%%=*}
  units+=("$unit")
  logs="$work/logs/asap7/dnb_unit_${unit}/base"
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config_unit.mk" DNB_CONFIG="$config"
    DNB_UNIT="$unit" WORK_HOME="$work" NUM_CORES="$jobs")
  if ((report_only)); then
    results="$work/results/asap7/dnb_unit_${unit}/base"
    if [[ ! -f "$results/6_final.odb" || ! -f "$results/6_final.spef" ]]; then
      echo "FAIL pnr-report $unit: no routed design with parasitics in $results"
      status=1
      continue
    fi
    mkdir -p "$logs"
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=6_9_pnr_report \
      >"$logs/pnr_report_flow.log" 2>&1 \
      || { echo "FAIL pnr-report $unit: summary report (see $logs)"; status=1; continue; }
    "$root/syn/pnr_table.sh" "$work" "$unit" | tail -n 1
    continue
  fi
  UNIT_JOBS=1 "$root/syn/synth_units.sh" "$config" "$build" "$jobs" "$spec" \
    || { echo "FAIL pnr $unit: synthesis"; status=1; continue; }
  echo "pnr $unit: floorplan to route ($(date +%H:%M:%S))"
  "${flow[@]}" route "$logs/6_report.log" >"$logs/pnr_flow.log" 2>&1 \
    || { echo "FAIL pnr $unit: flow (see $logs/pnr_flow.log)"; status=1; continue; }
  "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=6_9_pnr_report \
    >>"$logs/pnr_flow.log" 2>&1 \
    || { echo "FAIL pnr $unit: summary report (see $logs/pnr_flow.log)"; status=1; continue; }
  echo "pnr $unit: done ($(date +%H:%M:%S))"
  "$root/syn/pnr_table.sh" "$work" "$unit" | tail -n 1
done

"$root/syn/pnr_table.sh" "$work" "${units[@]}" || status=1
exit $status
