#!/usr/bin/env bash
# Murphi model checks
set -uo pipefail

out=${1:-build/model}
mkdir -p "$out"
command -v rumur >/dev/null || { echo "model: rumur not installed (apt package rumur)"; echo "model: 0 passed, 1 failed"; exit 1; }

passed=0
failed=0
for name in sa_messages sa_pipeline; do
  echo "model: checking $name"
  if ! rumur --deadlock-detection stuck "model/$name.m" -o "$out/$name.c" ||
     ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "model: $name did not build"
    failed=$((failed + 1))
    continue
  fi

  # Run with the five-minute limit
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  grep -E "states, .* rules fired" "$out/$name.log" | tail -1
  if [ $rc -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "model: $name passed"
    passed=$((passed + 1))
  else
    echo "model: $name FAILED (exit $rc), see $out/$name.log"
    failed=$((failed + 1))
  fi
done

echo "model: $passed passed, $failed failed"
[ $failed -eq 0 ]
