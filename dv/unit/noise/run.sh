#!/bin/sh
# Builds and runs the noise unit testbench: RTL_DIR=rtl run.sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
RTL=$ROOT/${RTL_DIR:-rtl}
OUT=$ROOT/build/clutter/noise
mkdir -p "$OUT"
verilator --binary --assert --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_noise -I"$RTL/common" \
  "$RTL/common/prt_pkg.sv" \
  "$RTL/common/prt_lfsr.sv" \
  "$RTL/common/prt_gauss_rom.sv" \
  "$RTL/common/prt_gauss.sv" \
  "$RTL/noise/prt_noise.sv" \
  "$ROOT/dv/unit/noise/tb_noise.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 1; }
"$OUT/Vtb_noise" | tee "$OUT/run.log"
grep -q ' 0 failed' "$OUT/run.log"
