#!/bin/sh
# Builds and runs the AGC sum testbench: RTL_DIR=rtl run_agc_sum.sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
RTL=$ROOT/${RTL_DIR:-rtl}
OUT=$ROOT/build/clutter/agc_sum
mkdir -p "$OUT"
verilator --binary --assert --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_agc_sum -I"$RTL/common" \
  "$RTL/common/prt_pkg.sv" \
  "$RTL/agc/prt_agc.sv" \
  "$ROOT/dv/unit/clutter/tb_agc_sum.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 1; }
"$OUT/Vtb_agc_sum" | tee "$OUT/run.log"
grep -q ' 0 failed' "$OUT/run.log"
