#!/usr/bin/env bash
# ============================================================================
# run.sh
# Line, branch and cover point coverage of the RTL
# ============================================================================
set -uo pipefail

build="${1:?usage: run.sh <build folder> [generated test inputs]}"
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../.." && pwd)"
mkdir -p "$build"
build="$(cd "$build" && pwd)"
cases="${2:-$build/cases}"
mkdir -p "$cases"
cases="$(cd "$cases" && pwd)"
start=$(date +%s)

# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------

lists=()
for area in common_tb iso ring auth cluster mbist top sched_extra cov_extra; do
  [ -f "$root/dv/tb/$area/tests.txt" ] && lists+=("$root/dv/tb/$area/tests.txt")
done

# ----------------------------------------------------------------------------
# Builds and runs
# ----------------------------------------------------------------------------

rm -rf "$build/runs"
cd "$root"
python3 "$here/run.py" --build "$build" --cases "$cases" --jobs "${COVERAGE_JOBS:-$(nproc)}" \
  --reference "${lists[@]}"
run_status=$?

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------

data=$(find "$build/runs" -name coverage.dat | sort)
if [ -z "$data" ]; then
  echo "no coverage data"
  echo "0 1 0" > "$build/summary"
  exit 1
fi
# shellcheck disable=SC2086
verilator_coverage --write "$build/merged.dat" $data > "$build/merge.log" 2>&1 || {
  echo "merge failed, see $build/merge.log"
  echo "0 1 0" > "$build/summary"
  exit 1
}
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  > "$build/annotate.log" 2>&1

python3 "$here/report.py" "$build/merged.dat" \
  --exclusions "$here/exclusions.txt" \
  --details "$build/uncovered.txt" \
  --summary "$build/summary" \
  --lists "${lists[@]}"
report_status=$?

echo "run time $(( $(date +%s) - start )) s"
if [ "$run_status" -ne 0 ]; then
  echo "a build, case generation or test run failed; figures are incomplete"
  passed=0
  failed=0
  [ -f "$build/summary" ] && read -r passed failed _ < "$build/summary"
  echo "$passed $((failed + 1)) 0" > "$build/summary"
  exit 1
fi
exit "$report_status"
