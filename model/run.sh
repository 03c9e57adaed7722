#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the ring replay model checks
# ============================================================================
set -euo pipefail

out="${1:?usage: run.sh <output folder>}"
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
mkdir -p "${out}"

# Copy of a model with constants replaced, as NAME=VALUE pairs
variant() {
  local source="$1" target="$2"
  shift 2
  local edits=()
  for pair in "$@"; do
    if ! grep -q "^  ${pair%%=*} *:" "${here}/${source}"; then
      echo "run.sh: ${source} has no constant ${pair%%=*}" >&2
      exit 1
    fi
    edits+=(-e "s/^\(  ${pair%%=*} *: *\)[^;]*;/\1${pair#*=};/")
  done
  sed -e "" "${edits[@]}" "${here}/${source}" >"${out}/${target}.m"
}

# Destination protocol with windows of two and three, then the host pipeline
variant snet_replay.m snet_replay_w2
variant snet_replay.m snet_replay_w3 WinDepth=3
variant snet_host_pipe.m snet_host_pipe

# Group protocol: two groups over the shared space, a member's power loss,
# member 0's own stream beside the group stream, and both with a power loss
variant snet_group.m snet_group_two
variant snet_group.m snet_group_power NumGrp=1 PowerLosses=1 GrpFirst=14 CheckProgress=true
variant snet_group.m snet_group_dest NumGrp=1 DestStream=true OtherRuns=0 CheckProgress=true
variant snet_group.m snet_group_dest_power NumGrp=1 NumDst=1 DestStream=true OtherRuns=0 \
  PowerLosses=1

# Host pipeline with the group window: no faults with READs, longer
# payloads and gaps, one fault, two faults over the seq wrap, power losses
variant snet_host_group.m snet_host_group_clean GrpReads=true

# The progress check of one fault runs with every group request naming both
# members, because with free masks it took just over five minutes
variant snet_host_group.m snet_host_group_fault Faults=1 MaxLen=1 PayloadGaps=false \
  RunGaps=false CheckProgress=false
variant snet_host_group.m snet_host_group_fault_both GrpBoth=true Faults=1 MaxLen=1 \
  PayloadGaps=false RunGaps=false
variant snet_host_group.m snet_host_group_limit NumDst=0 Faults=2 MaxLen=1 PayloadGaps=false \
  RunGaps=false GrpFirst=15 ReplayFirst=1
variant snet_host_group.m snet_host_group_power NumGrp=1 PowerLosses=1 MaxLen=1 \
  PayloadGaps=false RunGaps=false DstFirst=15
variant snet_host_group.m snet_host_group_power_two NumDst=0 PowerLosses=1 MaxLen=1 \
  PayloadGaps=false RunGaps=false
variant snet_host_group.m snet_host_group_power_fault NumGrp=1 NumDst=0 Faults=1 \
  PowerLosses=1 MaxLen=1 PayloadGaps=false RunGaps=false

# Two threads, as the machine is shared
status=0
for model in snet_replay_w2 snet_replay_w3 snet_host_pipe \
  snet_group_two snet_group_power snet_group_dest snet_group_dest_power \
  snet_host_group_clean snet_host_group_fault snet_host_group_fault_both \
  snet_host_group_limit snet_host_group_power snet_host_group_power_two \
  snet_host_group_power_fault; do
  rumur --threads 2 --deadlock-detection stuck --output "${out}/${model}.c" "${out}/${model}.m"
  cc -O2 -mcx16 -o "${out}/${model}" "${out}/${model}.c" -lpthread
  if "${out}/${model}" >"${out}/${model}.log" 2>&1 &&
    grep -q "No error found" "${out}/${model}.log"; then
    echo "${model}: $(grep -A2 'State Space' "${out}/${model}.log" | tail -1 | sed 's/^[[:space:]]*//')"
  else
    echo "${model}: FAILED, see ${out}/${model}.log"
    status=1
  fi
done
exit "${status}"
