#!/usr/bin/env bash
# ============================================================================
# gen.sh
# PRESENT-80 responses for the unlock tests
# ============================================================================
set -euo pipefail

out="${1:?usage: gen.sh <folder>}"
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../../.." && pwd)"

mkdir -p "$out"
python3 "$root/dv/model/auth_gen.py" "$out"
