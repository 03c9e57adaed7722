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
limit=${FORMAL_LIMIT:-900}
jobs=${FORMAL_JOBS:-$(nproc)}
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1

# Proofs that take minutes start first, so that the last ones to start are
# short and the run ends soon after its longest proof
first="snet_node snet_ring_group snet_ring_far snet_ring_near cdc_hs chain_pairing req_len_win snet_ring_clean req_len_ctx"

# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------

run_proof() {
  local sby_file=$1
  local name mode depth engine kind start elapsed status work_dir result
  name=$(basename "$sby_file" .sby)
  work_dir="$build_dir/$name"
  result="$build_dir/$name.result"

  # Kind and depth come from the proof file itself
  mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
  depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$sby_file")
  if [ "$mode" = "prove" ] && [ "${engine%% -*}" = "abc pdr" ]; then
    kind="unbounded, $engine"
  elif [ "$mode" = "prove" ]; then
    kind="unbounded, $engine k-induction, depth ${depth:-20}"
  else
    kind="bounded, $engine, depth ${depth:-20}"
  fi

  start=$(date +%s)
  # A proof that runs past the limit is undecided and fails
  (cd "$(dirname "$sby_file")" &&
    timeout --kill-after=30 "$limit" sby -f -d "$work_dir" "$(basename "$sby_file")") \
    >"$build_dir/$name.log" 2>&1
  elapsed=$(($(date +%s) - start))

  # Only a PASS written by the tool counts, anything else did not finish
  status=""
  if [ -f "$work_dir/status" ]; then
    status=$(awk '{ print $1; exit }' "$work_dir/status")
  fi
  if [ "$status" = "PASS" ]; then
    echo "PASS $name ($kind) ${elapsed}s" >"$result"
  else
    {
      echo "FAIL $name ($kind) ${elapsed}s, status ${status:-none}, log $build_dir/$name.log"
      grep -h "failed assertion\|counterexample trace" "$build_dir/$name.log" | sed 's/^/  /'
    } >"$result"
  fi
  head -n 1 "$result"
}

# ----------------------------------------------------------------------------
# Proofs side by side
# ----------------------------------------------------------------------------

proofs=()
for name in $first; do
  for sby_file in "$formal_dir"/*/"$name".sby; do
    [ -f "$sby_file" ] && proofs+=("$sby_file")
  done
done
for sby_file in "$formal_dir"/*/*.sby; do
  case " $first " in
    *" $(basename "$sby_file" .sby) "*) ;;
    *) proofs+=("$sby_file") ;;
  esac
done

rm -f "$build_dir"/*.result
echo "${#proofs[@]} proofs, $jobs at a time, each stopped after ${limit}s"
running=0
for sby_file in "${proofs[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_proof "$sby_file" &
  running=$((running + 1))
done
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# A proof without a result line did not run and fails
passed=0
failed=0
echo "results"
for sby_file in "$formal_dir"/*/*.sby; do
  name=$(basename "$sby_file" .sby)
  result="$build_dir/$name.result"
  if [ -f "$result" ] && [ "$(awk '{ print $1; exit }' "$result")" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [ -f "$result" ] || echo "FAIL $name, no result" >"$result"
  fi
  cat "$result"
done

echo "$passed passed, $failed failed"
echo "$passed $failed 0" >"$build_dir/summary"

if [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
  exit 1
fi
exit 0
