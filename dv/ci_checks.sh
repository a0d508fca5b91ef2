#!/usr/bin/env bash
# runs every CI target, keeps going past failures, and closes with the plain count
set -u
mkdir -p build
log=build/ci.log
: > "$log"
for target in lint elab test mutants formal; do
  echo "== make $target" | tee -a "$log"
  make --no-print-directory "$target" 2>&1 | tee -a "$log"
done
passed=$(grep -cE '^PASS ' "$log")
failed=$(grep -cE '^FAIL ' "$log")
known=$(grep -cE '^KNOWN ' "$log")
echo "known failures (listed in README): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
