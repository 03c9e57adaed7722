#!/usr/bin/env bash
# ============================================================================
# gen.sh
# Memory collar bench cases from the model
# ============================================================================
set -euo pipefail

out="${1:?usage: gen.sh <folder>}"
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../../.." && pwd)"

mkdir -p "$out"
python3 "$root/dv/model/memmodel_gen.py" "$out"
