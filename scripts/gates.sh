#!/usr/bin/env bash
# Gate-level checks of one configuration's synthesized netlist (make gates CONFIG=rfctl), after
# make synth CONFIG=<config> with the same BUILD. Two checks, both from the mapped netlist of the
# flow ($(BUILD)/synth/<config>/results/asap7/dnb_d2d_<config>/base/1_2_yosys.v):
#  1. Verilator: the two-die testbench (dv/tb, the configuration's define) with both dies built
#     from the netlist, on the platform's combinational cell models (verilog/stdcell of the ORFS
#     ASAP7 platform, read where they lie), the project's models of the sequential cells and
#     memory macros (dv/models/asap7), runs one top-level test: bring-up and AXI writes both ways
#     checked by the scoreboard against the reference model (GATES_TEST, default f68_wr_rfctl,
#     with GATES_WRITES writes per direction). The testbench's bound checkers and coverage probes
#     look inside the RTL hierarchy and are left out.
#  2. Icarus: one die's netlist alone, from unknown state, on the platform's cell models (all of
#     them, UDPs included) and the macro models; after the resets every control output is checked
#     bit by bit for X or Z (scripts/gate_xcheck_tb.py writes the testbench from the port list).
# Each check prints PASS or FAIL with its log; the script exits 1 if either fails, and at once if
# the netlist, a tool or a cell library is missing. Not part of the per-landing CI (the gate-level
# build takes long). See the chapter "Build and check flow", section "Gate-level checks".
# Usage: scripts/gates.sh CONFIG BUILD JOBS   (environment: FLOW_HOME; GATES_TEST, GATES_WRITES,
#        GATES_SEED, GATES_TIMEOUT per simulation, GATES_ONLY=verilator|icarus to run one check)
set -u
cd "$(dirname "$0")/.."
config=${1:?usage: gates.sh CONFIG BUILD JOBS}
build=${2:-build}
jobs=${3:-2}
design=dnb_d2d_$config
netlist=$(realpath -m "$build/synth/$config/results/asap7/$design/base/1_2_yosys.v")
out=$(realpath -m "$build/gates/$config")
test_name=${GATES_TEST:-f68_wr_${config}}
writes=${GATES_WRITES:-24}
seed=${GATES_SEED:-1}
only=${GATES_ONLY:-}
# Time limit of each simulation (seconds); a run that reaches it fails.
limit=${GATES_TIMEOUT:-7200}
cells=${FLOW_HOME:-/nonexistent}/platforms/asap7/verilog/stdcell

fail() {
  echo "FAIL gates: $*"
  exit 1
}

# The files of a file list (paths relative to the repository root), nested "-f LIST" lines
# expanded in place; other option lines are dropped.
expand_flist() {
  local word
  while read -r word rest; do
    case "$word" in
      -f) expand_flist "$rest" ;;
      "" | -* | +* | "#"* | //*) ;;
      *) echo "$word" ;;
    esac
  done <"$1"
}

[ -f "$netlist" ] || fail "no netlist $netlist (run make synth CONFIG=$config BUILD=$build first)"
[ -f "dv/tb/tb_$config.f" ] || fail "no testbench file list dv/tb/tb_$config.f"
[ -d "$cells" ] || fail "no ASAP7 cell models in $cells (FLOW_HOME)"
for tool in verilator iverilog vvp python3; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
mkdir -p "$out"
comb_cells=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v)
seq_cells=("$cells"/asap7sc7p5t_SEQ_RVT_*.v)
for f in "${comb_cells[@]}" "${seq_cells[@]}"; do
  [ -f "$f" ] || fail "missing cell library $f"
done
macro_models=(dv/models/asap7/fake*.v dv/models/asap7/dnb_asap7_*_model.v)
# The netlist's cell types: every sequential one needs a project model for Verilator.
grep -o -E '^\s*[A-Za-z0-9_]+_ASAP7_75t_R\s' "$netlist" | sort | uniq -c | sort -rn \
  >"$out/cell_types.txt"
seq_types=$(awk '{print $2}' "$out/cell_types.txt" | grep -E '^(DFF|DHL|DLL|ICG|SDF)' || true)
seq_models=()
for t in $seq_types; do
  [ -f "dv/models/asap7/$t.v" ] || fail "netlist uses $t, which has no model dv/models/asap7/$t.v"
  seq_models+=("dv/models/asap7/$t.v")
done
echo "gates: netlist $netlist ($(awk '{n += $1} END {print n}' "$out/cell_types.txt") cells;" \
  "sequential: $(echo $seq_types))"
status=0

# ------------------------------------------------------------------------------------------------
# 1. Verilator: top-level test on two netlist dies
# ------------------------------------------------------------------------------------------------
if [ -z "$only" ] || [ "$only" = verilator ]; then
  vdir="$out/verilator"
  mkdir -p "$vdir/cells"
  # Verilator's instance inlining (V3Inline) counts, for every instance, the instances of its
  # module by walking a list, which is quadratic in the instances of one cell type: about 55,000
  # flip-flops and 55,000 AO21 gates per die here (on cuts of the netlist, 9 s for 20,000 cells,
  # 115 s for 40,000; the whole netlist spent 97 % of its first 7 CPU minutes there). So Yosys
  # first flattens the netlist onto the cells' logic: the platform's
  # combinational models (their specify blocks and UDP tables removed, which Yosys does not read;
  # the functions are the models' gate primitives) and the project's sequential models, the
  # memory macros kept as black boxes for their models below (proc turns the sequential models'
  # processes into flip-flop and latch cells). No logic optimization: opt_clean
  # only removes the cells that drive nothing, and the internal net names (-purge: the ports
  # stay), which would otherwise give Verilator 1.7 million named nets to read and link.
  for f in "${comb_cells[@]}"; do
    sed -E '/^\s*specify\b/,/^\s*endspecify\b/d; /^\s*primitive\b/,/^\s*endprimitive\b/d' \
      "$f" >"$vdir/cells/$(basename "$f")"
  done
  flat="$vdir/${design}_flat.v"
  {
    echo "read_verilog -lib ${macro_models[*]}"
    echo "read_verilog $vdir/cells/*.v ${seq_models[*]}"
    echo "read_verilog $netlist"
    echo "hierarchy -check -top $design"
    echo "proc"
    echo "flatten -noscopeinfo"
    echo "opt_clean -purge"
    echo "stat"
    echo "write_verilog -noattr $flat"
  } >"$vdir/flatten.ys"
  # The testbench file list of the configuration, with the RTL replaced by the packages, the
  # flattened netlist and the macro models, and without the bound checkers and coverage binds
  # (they name RTL modules and signals that the netlist does not have). The packages:
  # rtl/pkg/pkg.f (the common packages and interfaces) and every other package file (*_pkg.sv)
  # of the configuration's file list, in list order, since test classes name unit packages (the
  # adapter's LSM states, the register map).
  {
    grep -E '^\+define\+' "dv/tb/tb_$config.f"
    echo "-f rtl/pkg/pkg.f"
    expand_flist "rtl/$design.f" | grep -E '_pkg\.sv$' | grep -v -x -F -f <(expand_flist \
      rtl/pkg/pkg.f) | awk '!seen[$0]++'
    echo "$flat"
    printf '%s\n' "${macro_models[@]}"
    # The error-injection package of the adapter checkers (no bind), which test classes name.
    echo "dv/assertions/dnb_adapter_sva_pkg.sv"
    grep -v -E 'dnb_cov_bind\.sv' dv/tb/tb.f
  } >"$vdir/files.f"
  # Flags as scripts/run_tests.py builds the tests, plus the waivers the netlist and the models
  # need (timescales, lint findings of a generated netlist). No tracing. --stats writes the time
  # and memory of each verilation stage (obj/*__stats.txt).
  # The generated C++ of a netlist is large and straight-line, and every compile unit reads the
  # model's header with one member per netlist net: the files are concatenated into two groups
  # per job, and compiled without optimization, which shortens the build more than it slows the
  # short run. Each step's wall time, CPU time and peak memory go to the log (/usr/bin/time).
  groups=$((2 * jobs))
  ((groups >= 2)) || groups=2
  log="$vdir/build.log"
  start=$(date +%s)
  tfmt="%e s wall, %U s user, %S s system, peak %M KB"
  : >"$log"
  # A flattened netlist newer than the netlist, whose Yosys run ended, is used again.
  if [[ -f "$flat" && "$flat" -nt "$netlist" ]] && grep -q '^End of script' "$vdir/flatten.log"
  then
    echo "gates: flattened netlist up to date: $flat" >>"$log"
  else
    rm -f "$flat"
    /usr/bin/time -f "gates: flatten $tfmt" yosys -q -l "$vdir/flatten.log" \
      -s "$vdir/flatten.ys" >>"$log" 2>&1
  fi
  if [ -f "$flat" ] \
    && /usr/bin/time -f "gates: verilation $tfmt" verilator --cc --exe --main --timing --assert \
    -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
    --verilate-jobs 1 --stats --top dnb_tb_top --output-split 20000 \
    --output-split-cfuncs 20000 --output-groups "$groups" --Mdir "$vdir/obj" -o Vgates \
    -f "$vdir/files.f" >>"$log" 2>&1 \
    && /usr/bin/time -f "gates: C++ build $tfmt" make -C "$vdir/obj" -f Vdnb_tb_top.mk \
      -j "$jobs" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 Vgates >>"$log" 2>&1; then
    echo "gates: Verilator build in $(($(date +%s) - start)) s, log: $log"
    grep -E '^gates: (flatten|verilation|C\+\+ build) ' "$log" | sed 's/^/    | /'
    run="$vdir/$test_name.seed$seed.log"
    start=$(date +%s)
    timeout "$limit" "$vdir/obj/Vgates" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +TEST="$test_name" +NUM_WRITES="$writes" +WATCHDOG_CYCLES=400000 >"$run" 2>&1
    rc=$?
    if [ "$rc" = 0 ] && grep -q '^TEST PASSED' "$run" \
      && ! grep -q -E 'TEST FAILED|%Error|%Fatal' "$run"; then
      echo "PASS gates verilator $test_name seed=$seed writes=$writes" \
        "($(($(date +%s) - start)) s) log: $run"
    else
      echo "FAIL gates verilator $test_name seed=$seed (exit code $rc) log: $run"
      tail -n 20 "$run" | sed 's/^/    | /'
      status=1
    fi
  else
    echo "FAIL gates verilator: build failed, log: $log"
    grep -E '%Error|error:|ERROR:' "$log" | head -n 20 | sed 's/^/    | /'
    status=1
  fi
fi

# ------------------------------------------------------------------------------------------------
# 2. Icarus: one die from unknown state, control outputs known after reset
# ------------------------------------------------------------------------------------------------
if [ -z "$only" ] || [ "$only" = icarus ]; then
  idir="$out/icarus"
  mkdir -p "$idir"
  log="$idir/xcheck.log"
  start=$(date +%s)
  if python3 scripts/gate_xcheck_tb.py "$netlist" "$design" "$idir/dnb_tb_gates_xcheck.v" \
    >"$log" 2>&1 \
    && iverilog -g2012 -gno-specify -o "$idir/xcheck.vvp" -s dnb_tb_gates_xcheck \
      "$idir/dnb_tb_gates_xcheck.v" "$netlist" "${comb_cells[@]}" "${seq_cells[@]}" \
      "${macro_models[@]}" >>"$log" 2>&1 \
    && timeout "$limit" vvp -n "$idir/xcheck.vvp" >>"$log" 2>&1 \
    && grep -q '^TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    echo "PASS gates icarus xcheck ($(($(date +%s) - start)) s): $(grep -m 1 '^XCHECK checked' \
      "$log" | cut -c 1-120)... log: $log"
  else
    echo "FAIL gates icarus xcheck ($(($(date +%s) - start)) s) log: $log"
    grep -E '^XCHECK|TEST FAILED|error|FAIL' "$log" | head -n 20 | sed 's/^/    | /'
    status=1
  fi
fi

exit $status
