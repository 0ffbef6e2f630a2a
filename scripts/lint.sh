#!/usr/bin/env bash
# Lint: for every target of lint/targets.txt, the checks its line names (default: Verilator -Wall
# with the waivers of lint/verilator.vlt, and slang with the options of lint/slang.f); then
# Verible's format check on every .sv/.svh/.v file under rtl/, dv/ and lint/. Every check is a
# job of its own; up to JOBS jobs run at once and the results are printed in the order of the
# targets once all have finished. A check that cannot run (missing tool, file list or test) fails.
# A target with the check "refused" names a configuration that must fail elaboration: slang
# must stop on it with the cfg_error message of dnb_d2d_top.
# Usage: scripts/lint.sh [BUILD_DIR [JOBS]]   (defaults: build, the number of cores)
set -u
cd "$(dirname "$0")/.."
out="${1:-build}/lint"
jobs="${2:-$(nproc)}"
mkdir -p "$out"
rm -f "$out"/*.log "$out"/*.rc "$out"/*.time "$out"/*.cmd
passed=0
failed=0
start=$(date +%s.%N)

# Checks, in the order printed: name, log, tool pattern of a bad line, pattern of a line required.
names=()
logs=()
bads=()
needs=()
pending=()  # early failures (printed first)

# add NAME LOG BAD NEED -- COMMAND...: queue one check.
add() {
  local id=${#names[@]}
  names+=("$1")
  logs+=("$2")
  bads+=("$3")
  needs+=("$4")
  shift 5
  printf '%q ' "$@" >"$out/$id.cmd"
}

# run ID: run the command of check ID; exit code and CPU time go beside the log.
run() {
  local id=$1 TIMEFORMAT='%R %U %S'
  { time bash -c "$(cat "$out/$id.cmd")" >"${logs[$id]}" 2>&1 </dev/null; } 2>"$out/$id.time"
  echo $? >"$out/$id.rc"
  # the exit code of 'time' is that of the command
}

for tool in verilator slang verible-verilog-format; do
  command -v "$tool" >/dev/null || pending+=("FAIL $tool is not on PATH")
done

# add_slang NAME OPTIONS TOP ARGS...: a slang check of a design with the options file OPTIONS.
add_slang() {
  local name=$1 options=$2 top=$3
  shift 3
  add "slang $name" "$out/$name.slang.log" ': (warning|error|fatal):' \
    '^Build succeeded: 0 errors, 0 warnings' -- \
    slang -f "$options" --error-limit=0 --top "$top" "$@"
}

# Unit-test benches: one slang check per test.cfg below a folder, read the way the test runner
# builds it (TOP, FILES, VFLAGS). Tests with the same TOP, FILES and VFLAGS share one build and
# one check (named after the first of them).
declare -A checked=()
add_tests() {
  local name=$1 folder=$2 options=$3 cfg test top files vflags item
  local found=0
  while IFS= read -r cfg; do
    found=1
    test=$(basename "$(dirname "$cfg")")
    top=$(sed -n 's/^TOP=//p' "$cfg")
    files=$(sed -n 's/^FILES=//p' "$cfg")
    vflags=$(sed -n 's/^VFLAGS=//p' "$cfg")
    if [ -z "$top" ] || [ -z "$files" ]; then
      pending+=("FAIL slang $name.$test: no TOP or FILES in $cfg")
      continue
    fi
    [ -n "${checked["$top|$files|$vflags"]:-}" ] && continue
    checked["$top|$files|$vflags"]=$test
    local args=()
    for item in $files; do
      case "$item" in *.f) args+=(-f "$item") ;; *) args+=("$item") ;; esac
    done
    # shellcheck disable=SC2206
    args+=($vflags)
    add_slang "$name.$test" "$options" "$top" "${args[@]}"
  done < <(find "$folder" -name test.cfg 2>/dev/null | sort)
  [ "$found" = 1 ] || pending+=("FAIL $name: no test.cfg below $folder")
}

targets=0
while read -r name top flist checks extra; do
  case "$name" in '' | '#'*) continue ;; esac
  targets=$((targets + 1))
  if [ -z "$flist" ] || [ -n "$extra" ]; then
    pending+=("FAIL lint/targets.txt: bad line '$name $top $flist $checks $extra'")
    continue
  fi
  checks=${checks:-verilator,slang,elab}
  if [ "$top" = - ]; then
    case ",$checks," in
      *,slang_tb,*) add_tests "$name" "$flist" lint/slang_tb.f ;;
      *) pending+=("FAIL lint/targets.txt: $name: a test folder target needs the check slang_tb") ;;
    esac
    continue
  fi
  if [ ! -f "$flist" ]; then
    pending+=("FAIL $name: file list $flist does not exist")
    continue
  fi
  for check in ${checks//,/ }; do
    case "$check" in
      verilator)
        add "verilator $name" "$out/$name.verilator.log" '^%(Warning|Error)' '' -- \
          verilator --lint-only -Wall --top-module "$top" lint/verilator.vlt -f "$flist"
        ;;
      slang) add_slang "$name" lint/slang.f "$top" -f "$flist" ;;
      slang_tb) add_slang "$name" lint/slang_tb.f "$top" -f "$flist" ;;
      refused)
        # A configuration that elaboration must refuse: slang has to fail, with the message of
        # dnb_d2d_top naming the cfg_error rule (an accepted configuration fails the check).
        add "refused $name" "$out/$name.refused.log" '^REFUSED CHECK FAILED' \
          'illegal configuration record, cfg_error rule [0-9]+: ' -- bash -c '
          slang -f lint/slang.f --error-limit=0 --top "$1" -f "$2"
          [ $? != 0 ] || echo "REFUSED CHECK FAILED: slang accepted the configuration"' \
          refused "$top" "$flist"
        ;;
      elab) ;;  # scripts/elab.sh
      *) pending+=("FAIL lint/targets.txt: $name: unknown check '$check'") ;;
    esac
  done
done <lint/targets.txt
[ "$targets" = 0 ] && pending+=("FAIL no target in lint/targets.txt")

# Verible format check, one file at a time: --verify exits 0 even on a file it cannot parse, so
# any message at all counts as a failure (on a parse error the file's text goes to stdout).
sources=$(find rtl dv lint -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \) 2>/dev/null | wc -l)
add "verible-format ($sources files)" "$out/format.log" '.' '' -- bash -c '
  count=0
  while IFS= read -r file; do
    count=$((count + 1))
    message=$(verible-verilog-format --flagfile=.verible-format --verify "$file" 2>&1 >/dev/null)
    rc=$?
    if [ -n "$message" ] || [ "$rc" != 0 ]; then
      echo "${message:-$file: verible-verilog-format exit code $rc}"
    fi
  done < <(find rtl dv lint -type f \( -name "*.sv" -o -name "*.svh" -o -name "*.v" \) \
    2>/dev/null | sort)
  [ "$count" != 0 ] || echo "no .sv/.svh/.v file under rtl/, dv/ or lint/"
'

# Run the checks, longest first (the Verilator and slang runs of the two-die targets), at most
# $jobs at a time.
order=()
for id in "${!names[@]}"; do
  case "${names[$id]}" in
    *tb_bbdfe* | *bbdfe) order=("$id" "${order[@]}") ;;
    *) order+=("$id") ;;
  esac
done
for id in "${order[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run "$id" &
done
wait

for line in "${pending[@]}"; do
  echo "$line"
  failed=$((failed + 1))
done
cpu=0
for id in "${!names[@]}"; do
  log=${logs[$id]}
  rc=$(cat "$out/$id.rc" 2>/dev/null || echo "?")
  read -r wall user sys <"$out/$id.time" 2>/dev/null || wall="?"
  took=""
  if [ "$wall" != "?" ]; then
    took=$(awk -v w="$wall" -v u="$user" -v s="$sys" 'BEGIN { printf " (%.1f s, cpu %.1f s)", w, u + s }')
    cpu=$(awk -v c="$cpu" -v u="$user" -v s="$sys" 'BEGIN { print c + u + s }')
  fi
  why=""
  if [ "$rc" != 0 ]; then
    why="exit code $rc"
  elif grep -q -E "${bads[$id]}" "$log"; then
    why="warnings or errors in the log"
  elif [ -n "${needs[$id]}" ] && ! grep -q -E "${needs[$id]}" "$log"; then
    why="no line matching '${needs[$id]}'"
  fi
  if [ -z "$why" ]; then
    echo "PASS ${names[$id]}$took log: $log"
    passed=$((passed + 1))
  else
    echo "FAIL ${names[$id]} ($why)$took log: $log"
    head -n 30 "$log" | sed 's/^/    | /'
    failed=$((failed + 1))
  fi
done

awk -v t0="$start" -v t1="$(date +%s.%N)" -v c="$cpu" -v j="$jobs" \
  'BEGIN { printf "lint: wall %.0f s, cpu %.0f s (user+sys of the checks), %d jobs at a time\n", t1 - t0, c, j }'
if [ "$failed" = 0 ]; then
  echo "lint: PASS (checks passed: $passed)"
else
  echo "lint: FAIL ($failed of $((passed + failed)) checks failed)"
fi
[ "$failed" = 0 ]
