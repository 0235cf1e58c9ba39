#!/bin/sh
# Builds and runs the tap bank smoke test:
# run.sh [w|m] [impulse|random|fullscale|flush|reset] [seed]
set -e
BUILD_NAME=${1:-w}
TEST=${2:-random}
SEED=${3:-1}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=$ROOT/build/taps/smoke_$BUILD_NAME
case $BUILD_NAME in
  w) BUILD_VALUE=0 ;;
  m) BUILD_VALUE=1 ;;
  *) echo "unknown build $BUILD_NAME" >&2; exit 2 ;;
esac
mkdir -p "$OUT"
verilator --cc --exe --build --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique \
  -Mdir "$OUT" --top-module prt_taps -GBUILD=$BUILD_VALUE -I"$ROOT/rtl/common" \
  -CFLAGS "-O1 -std=c++17 -DTAPS_BUILD_M=$BUILD_VALUE" -MAKEFLAGS -j2 \
  "$ROOT/rtl/common/prt_pkg.sv" \
  "$ROOT/rtl/macros/fakeram7_256x256.sv" \
  "$ROOT/rtl/common/prt_ram_sp.sv" \
  "$ROOT/rtl/taps/prt_taps_pkg.sv" \
  "$ROOT/rtl/taps/prt_window.sv" \
  "$ROOT/rtl/taps/prt_tap_shadow.sv" \
  "$ROOT/rtl/taps/prt_tap_prefetch.sv" \
  "$ROOT/rtl/taps/prt_tap_mac.sv" \
  "$ROOT/rtl/taps/prt_tap_tree.sv" \
  "$ROOT/rtl/taps/prt_taps.sv" \
  "$ROOT/dv/unit/taps_smoke/tb_taps_smoke.cpp" > "$OUT/build.log" 2>&1 \
    || { cat "$OUT/build.log"; exit 1; }
"$OUT/Vprt_taps" +test="$TEST" +seed="$SEED" +verilator+rand+reset+2 +verilator+seed+"$SEED" \
  | tee "$OUT/run_$TEST.log"
grep -q ' 0 failed' "$OUT/run_$TEST.log"
