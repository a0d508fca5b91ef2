#!/usr/bin/env bash
# runs every CI target under one job budget, keeps going past failures, and closes with the plain count
set -u
mkdir -p build/ci

# one target, its output kept until it ends
if [ "${1:-}" = --one ]; then
  target=$2
  # The tests take their cores first, because their largest group holds its cores from its start to
  # its end, then the proofs, whose longest tasks run on one core each for many minutes.
  case "$target" in
    test) ;;
    formal) sleep 5 ;;
    *) sleep 10 ;;
  esac
  # coverage reuses the Verilator builds and data of make test when both run
  after=()
  if [ "$target" = coverage ] && [[ " ${CI_TARGET_LIST:-} " == *" test "* ]]; then
    after=(COVERAGE_AFTER=build/ci/test.time)
  fi
  start=$(date +%s)
  make --no-print-directory "$target" FORMAL_JOBS= "${after[@]}" > "build/ci/$target.log" 2>&1
  status=$?
  if [ "$status" -ne 0 ] && ! grep -qE '^FAIL ' "build/ci/$target.log"; then
    echo "FAIL ci/$target (make exited with $status)" >> "build/ci/$target.log"
  fi
  echo $(($(date +%s) - start)) > "build/ci/$target.time"
  echo "== make $target ($(cat "build/ci/$target.time") s)"
  cat "build/ci/$target.log"
  exit 0
fi

jobs=${CI_JOBS:-$(nproc)}
export CI_TARGET_LIST="$*"
log=build/ci.log
rm -f build/ci/*.log build/ci/*.time
echo "cores: $jobs" | tee "$log"
start=$(date +%s)
make --no-print-directory -k -j"$jobs" --jobserver-style=fifo --output-sync=target \
  $(for target in "$@"; do echo "ci-target/$target"; done) 2>&1 | tee -a "$log"
total=$(($(date +%s) - start))

{
  echo "== times"
  for target in "$@"; do
    echo "$target $(cat "build/ci/$target.time" 2>/dev/null || echo '?') s"
  done
  echo "all $total s on $jobs cores"
} | tee -a "$log"

for target in "$@"; do
  if [ ! -f "build/ci/$target.time" ]; then
    echo "FAIL ci/$target (did not run)" | tee -a "$log"
  fi
done
passed=$(grep -cE '^PASS ' "$log")
failed=$(grep -cE '^FAIL ' "$log")
known=$(grep -cE '^KNOWN ' "$log")
echo "known failures (listed in README): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
