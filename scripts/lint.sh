#!/usr/bin/env bash
# ============================================================================
# lint.sh
# Verilator and slang lint over every shipped file list
# ============================================================================
# Usage: lint.sh BUILD_DIR LIST:TOP [LIST:TOP ...]
set -u
build=$1
shift
mkdir -p "$build"
passed=0
failed=0

for entry in "$@"; do
  list=${entry%%:*}
  top=${entry##*:}
  name=$(basename "$list" .f)_$top
  if [ ! -f "$list" ]; then
    echo "FAIL   lint $name: missing file list $list"
    failed=$((failed + 1))
    continue
  fi

  if verilator --lint-only -Wall --top-module "$top" -f "$list" > "$build/$name.verilator.log" 2>&1; then
    echo "PASS   verilator -Wall $list ($top)"
    passed=$((passed + 1))
  else
    echo "FAIL   verilator -Wall $list ($top)"
    head -n 30 "$build/$name.verilator.log"
    failed=$((failed + 1))
  fi

  if slang --top "$top" -f "$list" > "$build/$name.slang.log" 2>&1 && ! grep -q "warning:" "$build/$name.slang.log"; then
    echo "PASS   slang $list ($top)"
    passed=$((passed + 1))
  else
    echo "FAIL   slang $list ($top)"
    grep -E "error|warning" "$build/$name.slang.log" | head -n 30
    failed=$((failed + 1))
  fi
done

echo "$passed $failed 0" > "$build/summary"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
