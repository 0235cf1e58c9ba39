#!/bin/sh
# =============================================================================
# run.sh : build and run the record queue test
# =============================================================================
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=$ROOT/build/geom_queue
mkdir -p "$OUT"
verilator --binary --assert --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_geom_queue \
  "$ROOT/rtl/macros/fakeram7_64x256.sv" \
  "$ROOT/rtl/macros/fakeram7_256x256.sv" \
  "$ROOT/rtl/common/prt_ram_sp.sv" \
  "$ROOT/rtl/geom/prt_geom_queue.sv" \
  "$ROOT/dv/unit/geom_queue/tb_geom_queue.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 1; }
"$OUT/Vtb_geom_queue" | tee "$OUT/run.log"
grep -q ' 0 failed' "$OUT/run.log"
