#!/usr/bin/env bash
# usage: verilator_build.sh PORTS DIR, builds DIR/tb_top for NUM_PORTS = PORTS (4 or 16)
#        verilator_build.sh unit DIR FILES TOP, builds DIR/tb_top of a unit testbench
set -euo pipefail

mode=${1:?ports or unit}
dir=${2:?build folder}
jobs=${VERILATOR_JOBS:-2}

case "$mode" in
  4) sources=(--top-module tb_top -f dv/top/tb_top.f dv/coverage/alk_cover.sv) ;;
  16) sources=(--top-module tb_top +define+TB_NUM_PORTS=16 -f dv/top/tb_top.f dv/coverage/alk_cover.sv) ;;
  unit) sources=(--top-module "${4:?top}" -f "${3:?file list}") ;;
  *)
    echo "verilator_build.sh: PORTS must be 4 or 16, or unit, not $mode" >&2
    exit 2
    ;;
esac

mkdir -p "$dir"
rm -f "$dir/tb_top"

# Every build compiles the same Verilator runtime, so a compiler cache shared by the builds of one tree
# saves most of the cost of a small unit testbench.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

# Unit testbenches whose tests take only seconds in all are compiled without optimization, because the
# build saves more CPU time than the runs lose. A testbench whose tests grow long goes back to -Os.
optimize=()
case "$mode ${3:-}@${4:-}" in
  "unit dv/csr/tb_csr.f@tb_csr" | "unit dv/fdb/tb_fdb.f@tb_fdb" | "unit dv/ibuf/tb_ibuf.f@tb_ibuf" | \
    "unit dv/obuf/tb_obuf.f@tb_obuf" | "unit dv/obuf/tb_obuf.f@tb_obuf4" | "unit dv/model/tb_model.f@tb_model" | \
    "unit dv/sched/tb_sched.f@tb_sched4" | "unit dv/sched/tb_sched_walk.f@tb_sched_walk4" | \
    "unit dv/sched/tb_xbar.f@tb_xbar")
    optimize=(-MAKEFLAGS "OPT_FAST=-O0")
    ;;
esac

# The sequential blocks of the whole switch become functions of over 10,000 statements, and the
# compiler's optimizer is far worse than linear on those (five minutes for one of them). Splitting
# them at 1,000 statements brings each file down to seconds at the default optimization.
verilator --cc --exe --build --timing --assert \
  -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user dv/coverage/tb_coverage.vlt \
  --output-split 20000 --output-split-cfuncs 1000 \
  -j "$jobs" --prefix Vtb \
  "${sources[@]}" dv/top/tb_main.cpp \
  -Mdir "$dir/obj" -o tb_top "${optimize[@]}"

# a reader that waits for the executable never sees it half written
cp "$dir/obj/tb_top" "$dir/tb_top.new"
mv "$dir/tb_top.new" "$dir/tb_top"
