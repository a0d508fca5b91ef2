#!/usr/bin/env bash
# builds the top-level testbench with Verilator and runs one test; usage: verilator_run.sh TEST SEED [DIR]
# Lint and style warnings are left to make lint, and the C++ is built without optimization because the
# optimized build of the whole switch takes over 20 minutes.
set -euo pipefail
test_name=$1
seed=$2
dir=${3:-build/verilator}
mkdir -p "$dir"
verilator --binary --timing --assert -j "$(nproc)" -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_top -Mdir "$dir/obj" -f dv/top/tb_top.f -o tb_top \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" > "$dir/build.log" 2>&1
"$dir/obj/tb_top" +test="$test_name" +verilator+seed+"$seed" > "$dir/$test_name.log" 2>&1
grep -q "^TEST PASSED" "$dir/$test_name.log"
