#!/usr/bin/env bash
# Unit-by-unit synthesis and post-synthesis timing of one configuration with ORFS (called by
# syn/synth.mk: make synth CONFIG=bbdfe). Usage:
#   syn/synth_units.sh CONFIG BUILD JOBS UNIT=INSTANCE...
# CONFIG is rfctl or bbdfe; each UNIT=INSTANCE names a unit and its instance path below the
# configuration's top (u_top.u_packer). Steps:
#  1. the flow's read step (slang) on the whole configuration, once:
#     BUILD/synth/CONFIG_units/elab/.../1_1_yosys_canonicalize.rtlil;
#  2. per unit: syn/unit_extract.tcl keeps the instance's module as top dnb_unit_UNIT, then the
#     flow's synth and synth-report targets run on it with syn/config_unit.mk (syn/dnb_d2d.sdc in
#     unit mode), in BUILD/synth/CONFIG_units; a unit whose netlist is newer than the
#     elaboration is not run again;
#  3. syn/unit_table.sh prints the table of cells, area and worst slack per unit.
# UNIT_JOBS (environment, default 1) units run at a time, each with the flow's NUM_CORES set to
# JOBS / UNIT_JOBS (at least 1); synthesis is mostly single-threaded, so two units at a time use
# two cores. Each unit writes its own log folder; the per-unit lines come out as units finish.
# A unit whose run fails is reported FAIL in the table and the script exits 1 at the end.
set -u -o pipefail

config=$1
build=$(realpath -m "$2")
jobs=$3
shift 3
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the ORFS flow folder}"

work="$build/synth/${config}_units"
elab_work="$work/elab"
elab_rtlil="$elab_work/results/asap7/dnb_d2d_${config}/base/1_1_yosys_canonicalize.rtlil"
mkdir -p "$work"

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config_${config}.mk" WORK_HOME="$elab_work" \
  NUM_CORES="$jobs" "$elab_rtlil" || { echo "FAIL synth: elaboration of $config"; exit 1; }

unit_jobs=${UNIT_JOBS:-1}
unit_cores=$((jobs / unit_jobs))
((unit_cores >= 1)) || unit_cores=1

# One unit: extraction, the flow's synth and synth-report, the path report. Exit status 1 on
# failure (the reason is printed).
run_unit() {
  local unit=$1 inst=$2
  local top="dnb_unit_${unit}"
  local results="$work/results/asap7/$top/base"
  local objects="$work/objects/asap7/$top/base"
  local logs="$work/logs/asap7/$top/base"
  if [[ -f "$results/1_synth.odb" && "$results/1_synth.odb" -nt "$elab_rtlil" \
    && -f "$work/reports/asap7/$top/base/1_Post_synthesis.rpt" ]]; then
    echo "synth $unit: up to date"
    return 0
  fi
  # The instance's module: slang names each instance's module <module>$<top>.<instance path>.
  local module
  module=$(grep -E "^module \\\\[A-Za-z0-9_]+\\\$dnb_d2d_${config}\\.${inst//./\\.}\$" \
    "$elab_rtlil" | head -n 1 | cut -d' ' -f2)
  if [[ -z "$module" ]]; then
    echo "FAIL synth $unit: no module for instance $inst"
    return 1
  fi
  rm -rf "$results" "$objects" "$logs" "$work/reports/asap7/$top"
  mkdir -p "$results" "$objects" "$logs"
  # The flow's ABC delay target file (from the elaboration run), written before the unit's RTLIL
  # so that the flow takes the RTLIL as up to date and does not read the sources again.
  cp "$elab_work/results/asap7/dnb_d2d_${config}/base/clock_period.txt" "$results/"
  DNB_ELAB_RTLIL="$elab_rtlil" DNB_UNIT_MODULE="${module#\\}" DNB_UNIT_TOP="$top" \
    DNB_UNIT_RTLIL="$results/1_1_yosys_canonicalize.rtlil" \
    /usr/bin/time -f "unit_extract: %e s, peak %M KB" \
    yosys -q -c "$root/syn/unit_extract.tcl" >"$logs/1_0_extract.log" 2>&1 \
    || { echo "FAIL synth $unit: extraction"; return 1; }
  echo "synth $unit: $module"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config_unit.mk" DNB_CONFIG="$config" \
    DNB_UNIT="$unit" WORK_HOME="$work" NUM_CORES="$unit_cores" synth synth-report \
    >"$logs/flow.log" 2>&1 \
    || { echo "FAIL synth $unit: flow (see $logs)"; return 1; }
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config_unit.mk" DNB_CONFIG="$config" \
    DNB_UNIT="$unit" WORK_HOME="$work" NUM_CORES="$unit_cores" run \
    RUN_SCRIPT="$root/syn/unit_paths.tcl" RUN_LOG_NAME_STEM=1_3_unit_paths \
    >>"$logs/flow.log" 2>&1 \
    || { echo "FAIL synth $unit: path report (see $logs)"; return 1; }
  "$root/syn/unit_table.sh" "$work" "$unit" | tail -n 1
}

status=0
units=()
running=0
for spec in "$@"; do
  units+=("${spec%%=*}")
  if ((running >= unit_jobs)); then
    wait -n || status=1
    running=$((running - 1))
  fi
  run_unit "${spec%%=*}" "${spec#*=}" &
  running=$((running + 1))
done
while ((running > 0)); do
  wait -n || status=1
  running=$((running - 1))
done

"$root/syn/unit_table.sh" "$work" "${units[@]}" || status=1
exit $status
