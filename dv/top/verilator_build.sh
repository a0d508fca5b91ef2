#!/usr/bin/env bash
# usage: verilator_build.sh PORTS DIR, builds DIR/tb_top for NUM_PORTS = PORTS (4 or 16)
set -euo pipefail

ports=${1:?ports}
dir=${2:?build folder}
jobs=${VERILATOR_JOBS:-2}

case "$ports" in
  4) defines=() ;;
  16) defines=(+define+TB_NUM_PORTS=16) ;;
  *)
    echo "verilator_build.sh: PORTS must be 4 or 16, not $ports" >&2
    exit 2
    ;;
esac

mkdir -p "$dir"
rm -f "$dir/tb_top"

# The sequential blocks of the whole switch become functions of over 10,000 statements, and the
# compiler's optimizer is far worse than linear on those (five minutes for one of them). Splitting
# them at 1,000 statements brings each file down to seconds at the default optimization.
verilator --binary --timing --assert \
  -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user \
  --output-split 20000 --output-split-cfuncs 1000 \
  -j "$jobs" \
  --top-module tb_top "${defines[@]}" -f dv/top/tb_top.f dv/coverage/alk_cover.sv \
  -Mdir "$dir/obj" -o tb_top

cp "$dir/obj/tb_top" "$dir/tb_top"
