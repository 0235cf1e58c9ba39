#!/bin/sh
# Builds and runs the geometry unit testbench: run.sh [seed]
set -e
SEED=${1:-1}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=$ROOT/build/geom/tb
mkdir -p "$OUT"
verilator --cc --exe --build --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_geom -I"$ROOT/rtl/common" \
  -CFLAGS "-O2 -std=c++17" \
  "$ROOT/rtl/common/prt_pkg.sv" \
  "$ROOT/rtl/macros/fakeram7_256x256.sv" \
  "$ROOT/rtl/macros/fakeram7_64x256.sv" \
  "$ROOT/rtl/common/prt_ram_sp.sv" \
  "$ROOT/rtl/common/prt_fifo.sv" \
  "$ROOT/rtl/common/prt_sqrt.sv" \
  "$ROOT/rtl/common/prt_cordic_vec.sv" \
  "$ROOT/rtl/geom/prt_geom_queue.sv" \
  "$ROOT/rtl/geom/prt_geom_scatter.sv" \
  "$ROOT/rtl/geom/prt_geom.sv" \
  "$ROOT/dv/unit/geom/tb_geom.sv" \
  "$ROOT/dv/unit/geom/tb_geom.cpp" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 1; }
"$OUT/Vtb_geom" +seed="$SEED" | tee "$OUT/run.log"
grep -q ' 0 failed' "$OUT/run.log"
