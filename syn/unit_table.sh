#!/usr/bin/env bash
# Prints the per-unit table of a unit-by-unit synthesis (syn/synth_units.sh): cells, area,
# flip-flops and memory macros (Yosys stat of the mapped netlist), worst setup slack and total
# negative slack at the slow corner and worst hold slack and hold TNS at the fast corner
# (syn/unit_paths.tcl on the post-synthesis netlist: ideal clocks, before the layout's hold
# repair), run time and peak memory of the Yosys run. Usage: syn/unit_table.sh WORK UNIT...
# A unit without its reports prints FAIL and makes the exit status 1.
set -u -o pipefail
work=$1
shift
status=0
printf '%-16s %10s %12s %9s %7s %10s %12s %9s %11s %9s %9s\n' unit cells area_um2 flops macros \
  wns_ps tns_ps hold_ps hold_tns_ps yosys_s peak_MB
for unit in "$@"; do
  base="asap7/dnb_unit_${unit}/base"
  stat="$work/reports/$base/synth_stat.txt"
  rpt="$work/reports/$base/unit_summary.rpt"
  log="$work/logs/$base/1_2_yosys.log"
  if [[ ! -f "$stat" || ! -f "$rpt" ]]; then
    printf '%-16s FAIL (no reports)\n' "$unit"
    status=1
    continue
  fi
  # The last cell count and chip area of the stat report are those of the whole unit.
  cells=$(grep -E '^ +[0-9]+ +[0-9.E+-]+ +cells$' "$stat" | tail -n 1 | awk '{print $1}')
  area=$(grep -E 'Chip area' "$stat" | tail -n 1 | awk '{print $NF}')
  flops=$(grep -E '^ +[0-9]+ +[0-9.E+-]+ +DFF' "$stat" | awk '{n += $1} END {print n + 0}')
  macros=$(grep -E '^ +[0-9]+ +[0-9.E+-]+ +fake(ram7|regfile)_' "$stat" \
    | awk '{n += $1} END {print n + 0}')
  wns=$(awk '$1 == "wns_WC_ps" {print $2}' "$rpt")
  tns=$(awk '$1 == "tns_WC_ps" {print $2}' "$rpt")
  hold=$(awk '$1 == "hold_BC_ps" {print $2}' "$rpt")
  hold_tns=$(awk '$1 == "hold_tns_BC_ps" {print $2}' "$rpt")
  elapsed=$(grep -E '^Elapsed time:' "$log" | tail -n 1 \
    | sed -E 's/^Elapsed time: ([0-9:.]+).*/\1/' \
    | awk -F: '{s = 0; for (i = 1; i <= NF; i++) s = s * 60 + $i; printf "%.0f", s}')
  peak=$(grep -E 'Peak memory:' "$log" | tail -n 1 | sed -E 's/.*Peak memory: ([0-9]+)KB.*/\1/')
  printf '%-16s %10s %12s %9s %7s %10s %12s %9s %11s %9s %9s\n' "$unit" "${cells:-?}" \
    "${area:-?}" "$flops" "$macros" "${wns:-?}" "${tns:-?}" "${hold:-?}" "${hold_tns:-?}" \
    "${elapsed:-?}" "$((${peak:-0} / 1024))"
done
exit $status
