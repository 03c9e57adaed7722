#!/usr/bin/env bash
# ============================================================================
# run.sh
# Run every formal proof and summarize the results
# ============================================================================

set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build folder>" >&2
  exit 2
fi

formal_dir=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$1"
build_dir=$(cd "$1" && pwd)
passed=0
failed=0
limit=${FORMAL_LIMIT:-900}

for sby_file in "$formal_dir"/*/*.sby; do
  name=$(basename "$sby_file" .sby)
  work_dir="$build_dir/$name"

  # Kind and depth come from the proof file itself
  mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
  depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$sby_file")
  if [ "$mode" = "prove" ] && [ "$engine" = "abc pdr" ]; then
    kind="unbounded, $engine"
  elif [ "$mode" = "prove" ]; then
    kind="unbounded, $engine k-induction, depth ${depth:-20}"
  else
    kind="bounded, $engine, depth ${depth:-20}"
  fi

  start=$(date +%s)
  # A proof that runs past the limit is undecided and fails
  (cd "$(dirname "$sby_file")" &&
    timeout "$limit" sby -f -d "$work_dir" "$(basename "$sby_file")") \
    >"$build_dir/$name.log" 2>&1
  elapsed=$(($(date +%s) - start))

  # Only a PASS written by the tool counts, anything else did not finish
  status=""
  if [ -f "$work_dir/status" ]; then
    status=$(awk '{ print $1; exit }' "$work_dir/status")
  fi
  if [ "$status" = "PASS" ]; then
    echo "PASS $name ($kind) ${elapsed}s"
    passed=$((passed + 1))
  else
    echo "FAIL $name ($kind) ${elapsed}s, status ${status:-none}, log $build_dir/$name.log"
    grep -h "failed assertion\|counterexample trace" "$build_dir/$name.log" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
echo "$passed $failed 0" >"$build_dir/summary"

if [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
  exit 1
fi
exit 0
