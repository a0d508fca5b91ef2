#!/usr/bin/env bash
# runs every CI target under one job budget, keeps going past failures, and closes with the plain count
set -u
mkdir -p build/ci

# one target, its output kept until it ends
if [ "${1:-}" = --one ]; then
  target=$2
  # The tests take their cores first, because their longest runs set the end, then the proofs, whose
  # longest tasks run on one core each for many minutes.
  case "$target" in
    test) ;;
    formal) sleep 5 ;;
    *) sleep 10 ;;
  esac
  # coverage merges the data of make test, which make ci runs first
  merge=()
  if [ "$target" = coverage ]; then
    merge=(COVERAGE_MERGE=1)
  fi
  TIMEFORMAT='%R %U %S'
  { time make --no-print-directory "$target" FORMAL_JOBS= "${merge[@]}" > "build/ci/$target.log" 2>&1; } 2> "build/ci/$target.usage"
  status=$?
  if [ "$status" -ne 0 ] && ! grep -qE '^FAIL ' "build/ci/$target.log"; then
    echo "FAIL ci/$target (make exited with $status)" >> "build/ci/$target.log"
  fi
  awk '{ printf "%.0f %.0f\n", $1, $2 + $3 }' "build/ci/$target.usage" > "build/ci/$target.time"
  read -r wall cpu < "build/ci/$target.time"
  echo "== make $target ($wall s, cpu $cpu s)"
  cat "build/ci/$target.log"
  exit 0
fi

jobs=${CI_JOBS:-$(nproc)}
log=build/ci.log
rm -f build/ci/*.log build/ci/*.time build/ci/*.usage
echo "cores: $jobs" | tee "$log"
start=$(date +%s)
make --no-print-directory -k -j"$jobs" --jobserver-style=fifo --output-sync=target \
  $(for target in "$@"; do echo "ci-target/$target"; done) 2>&1 | tee -a "$log"
total=$(($(date +%s) - start))

{
  echo "== times (wall and CPU seconds)"
  cpu_total=0
  for target in "$@"; do
    if [ -f "build/ci/$target.time" ]; then
      read -r wall cpu < "build/ci/$target.time"
      cpu_total=$((cpu_total + cpu))
      echo "$target $wall s, cpu $cpu s"
    else
      echo "$target ? s, cpu ? s"
    fi
  done
  echo "all $total s on $jobs cores, cpu $cpu_total s"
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
