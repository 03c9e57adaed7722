#!/usr/bin/env bash
# ============================================================================
# gen.sh
# Plant netlist, gate table and top-level test programs
# ============================================================================
set -euo pipefail

out="${1:?usage: gen.sh <folder>}"
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
chain_length=8

mkdir -p "$out"
python3 -c "import kyupy, numba" || { echo "gen.sh: kyupy and numba are needed (dv/requirements.txt)"; exit 1; }

"$root/dv/plant/synth_plant.sh" "$chain_length" "$out/jlb_plant_netlist.v" "$out/synth_plant.log"
# The generators write cases of their own names, so they run side by side
pids=()
python3 "$root/dv/model/top_gen.py" "$out" \
  --netlist "$out/jlb_plant_netlist.v" \
  --chain-len "$chain_length" \
  --long-chain-len 32 \
  --faults 300 &
pids+=($!)
python3 "$root/dv/model/top_gen_mem.py" "$out" &
pids+=($!)
python3 "$root/dv/model/top_gen_repair.py" "$out" &
pids+=($!)
python3 "$root/dv/model/top_gen_group.py" "$out" \
  --netlist "$out/jlb_plant_netlist.v" \
  --chain-len "$chain_length" \
  --long-chain-len 32 &
pids+=($!)
python3 "$root/dv/model/top_gen_group_err.py" "$out" &
pids+=($!)
python3 "$root/dv/model/top_gen_los_dir.py" "$out" \
  --netlist "$out/jlb_plant_netlist.v" \
  --chain-len "$chain_length" \
  --long-chain-len 32 &
pids+=($!)
python3 "$root/dv/model/top_gen_los.py" "$out" \
  --netlist "$out/jlb_plant_netlist.v" \
  --chain-len "$chain_length" &
pids+=($!)
python3 "$root/dv/model/top_gen_chain.py" "$out" \
  --netlist "$out/jlb_plant_netlist.v" \
  --chain-len "$chain_length" \
  --long-chain-len 32 &
pids+=($!)
python3 "$root/dv/model/top_gen_poll_power.py" "$out" &
pids+=($!)
python3 "$root/dv/model/top_gen_hold_drop.py" "$out" \
  --netlist "$out/jlb_plant_netlist.v" \
  --chain-len "$chain_length" &
pids+=($!)

status=0
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit "$status"
