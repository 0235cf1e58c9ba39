#!/bin/sh
# Builds and runs the clutter unit testbench: RTL_DIR=rtl run.sh [w|m]
set -e
BUILD_NAME=${1:-w}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
RTL=$ROOT/${RTL_DIR:-rtl}
OUT=$ROOT/build/clutter/clutter_$BUILD_NAME
case $BUILD_NAME in
  w) BUILD_VALUE=0 ;;
  m) BUILD_VALUE=1 ;;
  *) echo "unknown build $BUILD_NAME" >&2; exit 2 ;;
esac
mkdir -p "$OUT"
verilator --binary --assert --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_clutter -GBUILD=$BUILD_VALUE -I"$RTL/common" \
  "$RTL/common/prt_pkg.sv" \
  "$RTL/macros/fakeram7_256x256.sv" \
  "$RTL/macros/fakeram7_64x256.sv" \
  "$RTL/common/prt_ram_sp.sv" \
  "$RTL/common/prt_lfsr.sv" \
  "$RTL/common/prt_gauss_rom.sv" \
  "$RTL/common/prt_gauss.sv" \
  "$RTL/common/prt_sqrt.sv" \
  "$RTL/common/prt_cordic_rot.sv" \
  "$RTL/clutter/prt_clutter_gain.sv" \
  "$RTL/clutter/prt_clutter_mix.sv" \
  "$RTL/clutter/prt_clutter.sv" \
  "$ROOT/dv/unit/clutter/tb_clutter.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 1; }
"$OUT/Vtb_clutter" | tee "$OUT/run.log"
grep -q ' 0 failed' "$OUT/run.log"
