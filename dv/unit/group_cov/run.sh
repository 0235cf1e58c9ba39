#!/bin/sh
# =============================================================================
# run.sh : grouper slot, empty set and flush testbench
# =============================================================================
# Usage: RTL_DIR=rtl run.sh [w|m] [BUILD_DIR]
set -e
BUILD_NAME=${1:-w}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
RTL=${RTL_DIR:-rtl}
case $RTL in /*) ;; *) RTL=$ROOT/$RTL ;; esac
OUT=${2:-$ROOT/build/cov/group_cov_$BUILD_NAME}
case $BUILD_NAME in
  w) BUILD_VALUE=0 ;;
  m) BUILD_VALUE=1 ;;
  *) echo "unknown build $BUILD_NAME" >&2; exit 2 ;;
esac
mkdir -p "$OUT"
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_group_cov -GBUILD=$BUILD_VALUE -I"$RTL/common" \
  "$RTL/common/prt_pkg.sv" \
  "$RTL/macros/fakeram7_256x256.sv" \
  "$RTL/common/prt_ram_sp.sv" \
  "$RTL/group/prt_group_match.sv" \
  "$RTL/group/prt_group_slots.sv" \
  "$RTL/group/prt_set_queue.sv" \
  "$RTL/group/prt_group.sv" \
  "$ROOT/dv/unit/group_cov/tb_group_cov.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 2; }
"$OUT/Vtb_group_cov" | tee "$OUT/run.log"
grep -q '^[0-9]* passed, 0 failed' "$OUT/run.log"
