#!/usr/bin/env bash
# Unit-by-unit synthesis and post-synthesis timing of one configuration with ORFS (called by
# syn/synth.mk: make synth CONFIG=bbdfe). Usage:
#   DNB_ALL_UNITS="UNIT=INSTANCE..." syn/synth_units.sh CONFIG BUILD JOBS UNIT=INSTANCE...
# CONFIG is rfctl or bbdfe; each UNIT=INSTANCE names a unit and its instance path below the
# configuration's top (u_top.u_packer), or top=u_top for the top's own logic. DNB_ALL_UNITS is
# every unit of the configuration (syn/synth.mk's SYNTH_UNITS), the units run being some of them.
# Steps:
#  1. the flow's read step (slang) on the whole configuration, once:
#     BUILD/synth/CONFIG_units/elab/.../1_1_yosys_canonicalize.rtlil;
#  2. syn/top_extract.tcl on it: the top's own logic as dnb_unit_top, and the budget check of the
#     unit boundaries (syn/dnb_d2d.sdc); a budget error stops the script (BUILD/synth/
#     CONFIG_units/extract/budget_check.txt);
#  3. per unit: syn/unit_extract.tcl keeps the instance's module as top dnb_unit_UNIT (the top's
#     logic comes from step 2), then the flow's synth and synth-report targets run on it with
#     syn/config_unit.mk (syn/dnb_d2d.sdc in unit mode), in BUILD/synth/CONFIG_units, and
#     syn/unit_paths.tcl writes the worst paths. A unit whose cut-out design is the same as that
#     of its netlist is not synthesized again; if the SDC has changed since its timing reports,
#     only its timing is made again (the flow's do-1_synth and do-synth-report on the netlist,
#     then the path report);
#  4. syn/unit_table.sh prints the table of cells, area and worst slack per unit.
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

# Each unit run must be one of DNB_ALL_UNITS with the same instance: the top's own logic is cut
# out around the instances of DNB_ALL_UNITS, so a unit missing there would be synthesized twice,
# once inside the top's logic, and its ports would escape the budget check.
: "${DNB_ALL_UNITS:?DNB_ALL_UNITS must list every unit of the configuration (syn/synth.mk)}"
for spec in "$@"; do
  [[ " $DNB_ALL_UNITS " == *" $spec "* ]] \
    || { echo "FAIL synth: $spec is not one of the units of the configuration ($DNB_ALL_UNITS)"
      exit 1; }
done

work="$build/synth/${config}_units"
elab_work="$work/elab"
elab_rtlil="$elab_work/results/asap7/dnb_d2d_${config}/base/1_1_yosys_canonicalize.rtlil"
mkdir -p "$work"

# The read step does not use the constraints; a fixed stand-in for SDC_FILE keeps a change of
# syn/dnb_d2d.sdc from reading the sources again (the flow's ABC delay file depends on SDC_FILE).
mkdir -p "$elab_work"
[[ -f "$elab_work/read_step.sdc" ]] \
  || echo "# stand-in: the read step takes no constraints" >"$elab_work/read_step.sdc"
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config_${config}.mk" WORK_HOME="$elab_work" \
  SDC_FILE="$elab_work/read_step.sdc" NUM_CORES="$jobs" "$elab_rtlil" \
  || { echo "FAIL synth: elaboration of $config"; exit 1; }

# The top's own logic and the budget check (every unit instance but the top's own logic).
extract="$work/extract"
mkdir -p "$extract"
unit_insts=()
for spec in $DNB_ALL_UNITS; do
  inst=${spec#*=}
  [[ "${spec%%=*}" == top ]] || unit_insts+=("${inst##*.}")
done
DNB_ELAB_RTLIL="$elab_rtlil" DNB_CONFIG_TOP="dnb_d2d_${config}" DNB_UNIT_INSTS="${unit_insts[*]}" \
  DNB_WORK="$extract" DNB_UNIT_RTLIL="$extract/dnb_unit_top.rtlil" DNB_SDC="$root/syn/dnb_d2d.sdc" \
  yosys -q -c "$root/syn/top_extract.tcl" >"$extract/top_extract.log" 2>&1 \
  || { echo "FAIL synth: top's own logic or unit budgets (see $extract/top_extract.log)"; exit 1; }
head -n 1 "$extract/budget_check.txt"

unit_jobs=${UNIT_JOBS:-1}
unit_cores=$((jobs / unit_jobs))
((unit_cores >= 1)) || unit_cores=1

# Two cut-out designs are the same when they differ in source locations and in the numbers of
# generated names at most (syn/rtlil_same.py).
same_design() {
  python3 "$root/syn/rtlil_same.py" "$1" "$2"
}

# One unit: extraction, the flow's synth and synth-report, the path report. Exit status 1 on
# failure (the reason is printed).
run_unit() {
  local unit=$1 inst=$2
  local top="dnb_unit_${unit}"
  local results="$work/results/asap7/$top/base"
  local objects="$work/objects/asap7/$top/base"
  local logs="$work/logs/asap7/$top/base"
  local reports="$work/reports/asap7/$top/base"
  local cut="$extract/$top.rtlil"
  local flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config_unit.mk" DNB_CONFIG="$config"
    DNB_UNIT="$unit" WORK_HOME="$work" NUM_CORES="$unit_cores")
  if [[ "$unit" != top ]]; then
    # The instance's module: slang names each instance's module <module>$<top>.<instance path>.
    local module
    module=$(grep -E "^module \\\\[A-Za-z0-9_]+\\\$dnb_d2d_${config}\\.${inst//./\\.}\$" \
      "$elab_rtlil" | head -n 1 | cut -d' ' -f2)
    if [[ -z "$module" ]]; then
      echo "FAIL synth $unit: no module for instance $inst"
      return 1
    fi
    DNB_ELAB_RTLIL="$elab_rtlil" DNB_UNIT_MODULE="${module#\\}" DNB_UNIT_TOP="$top" \
      DNB_UNIT_RTLIL="$cut" /usr/bin/time -f "unit_extract: %e s, peak %M KB" \
      yosys -q -c "$root/syn/unit_extract.tcl" >"$extract/$top.log" 2>&1 \
      || { echo "FAIL synth $unit: extraction (see $extract/$top.log)"; return 1; }
  fi
  if [[ -f "$results/1_2_yosys.v" && -f "$results/1_synth.odb" ]] \
    && same_design "$cut" "$results/1_1_yosys_canonicalize.rtlil"; then
    # Same design as the netlist. Timestamps in the flow's order (the flow would otherwise read
    # the sources again for a source file newer than the unit's cut-out design).
    touch "$results/clock_period.txt" "$results/1_1_yosys_canonicalize.rtlil"
    touch "$results/1_2_yosys.v"
    if cmp -s "$root/syn/dnb_d2d.sdc" "$results/1_2_yosys.sdc" \
      && [[ -f "$reports/1_Post_synthesis.rpt" && -f "$reports/unit_summary.rpt" ]]; then
      touch "$results/1_2_yosys.sdc" "$results/1_synth.odb"
      touch "$results/1_synth.sdc"
      echo "synth $unit: up to date"
      return 0
    fi
    echo "synth $unit: netlist up to date, timing again under the SDC"
    cp "$root/syn/dnb_d2d.sdc" "$results/1_2_yosys.sdc"
    "${flow[@]}" do-1_synth do-synth-report >>"$logs/flow.log" 2>&1 \
      || { echo "FAIL synth $unit: timing (see $logs)"; return 1; }
  else
    rm -rf "$results" "$objects" "$logs" "$reports"
    mkdir -p "$results" "$objects" "$logs"
    # The flow's ABC delay target file (from the elaboration run), written before the unit's
    # RTLIL so that the flow takes the RTLIL as up to date and does not read the sources again.
    cp "$elab_work/results/asap7/dnb_d2d_${config}/base/clock_period.txt" "$results/"
    cp "$cut" "$results/1_1_yosys_canonicalize.rtlil"
    [[ "$unit" == top ]] || cp "$extract/$top.log" "$logs/1_0_extract.log"
    echo "synth $unit: ${module:-the logic of u_top outside the units}"
    "${flow[@]}" synth synth-report >"$logs/flow.log" 2>&1 \
      || { echo "FAIL synth $unit: flow (see $logs)"; return 1; }
  fi
  "${flow[@]}" run RUN_SCRIPT="$root/syn/unit_paths.tcl" RUN_LOG_NAME_STEM=1_3_unit_paths \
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
