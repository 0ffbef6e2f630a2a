#!/usr/bin/env bash
# Elaboration check: for every target of lint/targets.txt whose checks include elab, Yosys reads
# the design once with read_slang (SYNTHESIS defined), the hierarchy kept, and checks it twice:
# with the hierarchy kept (every module checked on its own, so that a net that two modules drive
# through their ports, an interface modport for instance, is a multiple driver even where
# flattening would merge it), then flattened (loops and drivers across module boundaries). Each
# fails on any latch outside the clock-gate wrapper dnb_clk_gate, any combinational loop, any
# multiply driven net and any undriven net; both the exit code and the reports are checked. The
# targets run in parallel, at most JOBS Yosys runs at a time. See lint/README.rst.
# Usage: scripts/elab.sh [BUILD_DIR [JOBS]]   (defaults: build, the cores this process may use)
set -u
cd "$(dirname "$0")/.."
out="${1:-build}/elab"
jobs="${2:-$(nproc)}"
mkdir -p "$out"
rm -f "$out"/*.log "$out"/*.rpt "$out"/*.rc "$out"/*.ys
passed=0
failed=0
start=$(date +%s)

command -v yosys >/dev/null || { echo "FAIL yosys is not on PATH"; failed=1; }
# The ASAP7 RAM macros that the RAM wrappers instantiate under SYNTHESIS are black boxes whose
# ports come from the platform's Liberty files.
macros=(${FLOW_HOME:-/nonexistent}/platforms/asap7/lib/NLDM/fake{ram7,regfile}_*.lib)
[ -f "${macros[0]}" ] || { echo "FAIL no ASAP7 macro Liberty files: ${macros[0]}"; failed=1; }

# checks NAME MODE: the Yosys commands that check the design as it is at that point (MODE hier
# or flat), reports in NAME.MODE.*.rpt, closed by the marker line of the mode.
checks() {
  local rpt="$out/$1.$2"
  cat <<EOF
select -set latches t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u
select -set gate_latches @latches a:src=*/dnb_clk_gate.sv:* %i
select -set bad_latches @latches @gate_latches %d
tee -q -o $rpt.latch.rpt select -list @bad_latches
tee -q -o $rpt.gate.rpt select -list @gate_latches
tee -q -o $rpt.latch_q.rpt select -list @bad_latches %co1 w:* %i
# Loops, multiple drivers and undriven bits: judged from the report ("Found and reported N
# problems"), which must be there and say 0.
check
setundef -anyseq t:\$buf
tee -q -o $rpt.undriven.rpt select -list t:\$anyseq %co3 w:* %i w:\$* %d
log ELAB $2 CHECKS DONE
EOF
}

# script NAME TOP LIST: write the Yosys script of one target: read with the hierarchy kept,
# check, flatten, check again.
script() {
  local name=$1 top=$2 flist=$3
  # read_slang drives undriven bits with x through $buf cells, which setundef turns into
  # $anyseq cells so that they can be selected and listed. The unroll limit: the PHY's per-lane
  # loops (lanes x prefix levels x thermometer bits in the lane select) take more than
  # read_slang's default of 4000 loop iterations in Baseband-DFE.
  {
    cat <<EOF
read_liberty -lib ${macros[*]}
read_slang -D SYNTHESIS --unroll-limit=100000 --keep-hierarchy --top $top -f $flist
hierarchy -check -top $top
proc
EOF
    checks "$name" hier
    echo "flatten"
    checks "$name" flat
    cat <<EOF
select -assert-none @bad_latches
select -assert-none t:\$anyseq
EOF
  } >"$out/$name.ys"
}

# verdict NAME MODE: judge one mode of a finished target from the part of its log that the mode
# wrote, its exit code and its reports.
verdict() {
  local name=$1 mode=$2 rpt="$out/$1.$2" log="$out/$1.log" rc latches gates undriven problems
  local summary kind part
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo "?")
  count() { if [ -f "$1" ]; then grep -c . "$1"; else echo "?"; fi; }
  latches=$(count "$rpt.latch.rpt")
  gates=$(count "$rpt.gate.rpt")
  undriven=$(count "$rpt.undriven.rpt")
  # hier: the log up to its marker; flat: from the hier marker to the flat one
  if [ "$mode" = hier ]; then
    part=$(sed -n '1,/^ELAB hier CHECKS DONE$/p' "$log" 2>/dev/null)
  else
    part=$(sed -n '/^ELAB hier CHECKS DONE$/,/^ELAB flat CHECKS DONE$/p' "$log" 2>/dev/null \
      | sed '1d')
  fi
  problems=$(sed -n 's/^Found and reported \([0-9]*\) problems\.$/\1/p' <<<"$part" | head -n 1)
  summary="latches: $latches, clock-gate latches (allowed): $gates,"
  summary="$summary check problems (loops, conflicts): ${problems:-?}, undriven nets: $undriven"
  if [ "$rc" = 0 ] && grep -q "^ELAB $mode CHECKS DONE\$" <<<"$part" \
    && ! grep -q -E '^(ERROR|Warning):' <<<"$part" && [ "$latches$undriven$problems" = 000 ]; then
    echo "PASS elab $name $mode ($summary) log: $log"
    passed=$((passed + 1))
  else
    echo "FAIL elab $name $mode (exit code $rc; $summary) log: $log"
    grep -h -A 6 -E '^(ERROR|Warning):|: error:' "$log" 2>/dev/null | head -n 30 \
      | sed 's/^/    | /'
    for kind in latch_q undriven; do
      [ -s "$rpt.$kind.rpt" ] && sed "s/^/    | $kind: /" "$rpt.$kind.rpt" | head -n 20
    done
    failed=$((failed + 1))
  fi
}

targets=()
while read -r name top flist kinds extra; do
  case "$name" in '' | '#'*) continue ;; esac
  case ",${kinds:-elab}," in *,elab,*) ;; *) continue ;; esac
  if [ "$top" = - ] || [ -z "$flist" ] || [ -n "$extra" ] || [ ! -f "$flist" ]; then
    echo "FAIL elab $name: file list '$flist' does not exist (or bad line in lint/targets.txt)"
    failed=$((failed + 1))
    continue
  fi
  script "$name" "$top" "$flist"
  targets+=("$name")
done <lint/targets.txt
[ "${#targets[@]}" = 0 ] && { echo "FAIL no elab target in lint/targets.txt"; failed=1; }

for name in "${targets[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  (
    yosys -q -l "$out/$name.log" -s "$out/$name.ys" >/dev/null 2>&1
    echo $? >"$out/$name.rc"
  ) &
done
wait

for name in "${targets[@]}"; do
  verdict "$name" hier
  verdict "$name" flat
done
echo "elab: wall $(($(date +%s) - start)) s, $jobs jobs at a time"
if [ "$failed" = 0 ]; then
  echo "elab: PASS (checks passed: $passed)"
else
  echo "elab: FAIL ($failed of $((passed + failed)) checks failed)"
fi
[ "$failed" = 0 ]
