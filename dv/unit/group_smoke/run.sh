#!/bin/sh
# =============================================================================
# run.sh : build and run the grouper smoke test
# =============================================================================
# Usage: run.sh [w|m] [seed]. Exit status 0 only when every check passed.
set -e
BUILD_NAME=${1:-w}
SEED=${2:-1}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=$ROOT/build/group/smoke_$BUILD_NAME
case $BUILD_NAME in
  w) BUILD_VALUE=0 ;;
  m) BUILD_VALUE=1 ;;
  *) echo "unknown build $BUILD_NAME" >&2; exit 2 ;;
esac
mkdir -p "$OUT"
verilator --binary --assert --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_group_smoke \
  -GBUILD=$BUILD_VALUE -GSEED=$SEED -I"$ROOT/rtl/common" \
  "$ROOT/rtl/common/prt_pkg.sv" \
  "$ROOT/rtl/macros/fakeram7_256x256.sv" \
  "$ROOT/rtl/common/prt_ram_sp.sv" \
  "$ROOT/rtl/group/prt_group_match.sv" \
  "$ROOT/rtl/group/prt_group_slots.sv" \
  "$ROOT/rtl/group/prt_set_queue.sv" \
  "$ROOT/rtl/group/prt_group.sv" \
  "$ROOT/dv/unit/group_smoke/tb_group_smoke.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 1; }
"$OUT/Vtb_group_smoke" | tee "$OUT/run.log"
grep -q ' 0 failed' "$OUT/run.log"
