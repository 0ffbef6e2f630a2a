#!/usr/bin/env bash
# The CI command (make ci; .ci/run runs it): the six check targets in turn, each run even when an
# earlier one failed, the tests built once with coverage (COVERAGE=1) and run on the CI seed tier
# (SEEDS=ci), make coverage reading their data. Prints the wall and CPU time of each target (CPU:
# user and system time of all its processes) and closes with one line "ci: N passed, N failed"
# counting targets; exits 1 if any failed. See doc/flow.rst, "CI".
#   scripts/ci.sh BUILD JOBS
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
jobs=${2:-$(nproc)}
targets=(lint test elab coverage formal mutants)
passed=0
failed=0
summary=()
times_file=$(mktemp)
trap 'rm -f "$times_file"' EXIT
TIMEFORMAT='%R %U %S'
for target in "${targets[@]}"; do
  echo "ci: make $target (BUILD=$build JOBS=$jobs COVERAGE=1 SEEDS=ci)"
  # the time report goes to the file; make's own error output stays on stderr (fd 3)
  { time make --no-print-directory "$target" BUILD="$build" JOBS="$jobs" COVERAGE=1 SEEDS=ci \
      2>&3; } 3>&2 2>"$times_file"
  rc=$?
  read -r wall user sys <"$times_file" || { wall=0 user=0 sys=0; }
  cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.0f", u + s }')
  wall=$(awk -v w="$wall" 'BEGIN { printf "%.0f", w }')
  if [ "$rc" = 0 ]; then
    verdict=PASS
    passed=$((passed + 1))
  else
    verdict=FAIL
    failed=$((failed + 1))
  fi
  summary+=("$(printf '%-8s %-4s wall %6s s  cpu %7s s' "$target" "$verdict" "$wall" "$cpu")")
  echo "ci: make $target: $verdict (exit code $rc; wall $wall s, cpu $cpu s)"
done
echo "ci: targets on $jobs jobs:"
printf 'ci:   %s\n' "${summary[@]}"
echo "ci: $passed passed, $failed failed"
[ "$failed" = 0 ]
