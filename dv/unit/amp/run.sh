#!/bin/sh
# Builds and runs the amplitude unit smoke test in both builds: run.sh [w|m] [seed]
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILDS=${1:-"w m"}
SEED=${2:-20261220}
for B in $BUILDS; do
  case $B in
    w) SEL=0 ;;
    m) SEL=1 ;;
    *) echo "unknown build $B"; exit 1 ;;
  esac
  OUT=$ROOT/build/amp/tb_$B
  mkdir -p "$OUT"
  verilator --cc --exe --build --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
    -Mdir "$OUT" --top-module tb_amp -GBUILD_SEL=$SEL -I"$ROOT/rtl/common" \
    -CFLAGS "-O2 -std=c++17 -DBUILD_M=$SEL -I$ROOT/dv/unit/amp" \
    "$ROOT/rtl/common/prt_pkg.sv" \
    "$ROOT/rtl/macros/fakeram7_256x256.sv" \
    "$ROOT/rtl/common/prt_ram_sp.sv" \
    "$ROOT/rtl/common/prt_fifo.sv" \
    "$ROOT/rtl/common/prt_recip.sv" \
    "$ROOT/rtl/common/prt_cordic_rot.sv" \
    "$ROOT/rtl/amp/prt_amp_mul.sv" \
    "$ROOT/rtl/amp/prt_amp_delay.sv" \
    "$ROOT/rtl/amp/prt_amp_cos_rom.sv" \
    "$ROOT/rtl/amp/prt_amp_swerling_rom.sv" \
    "$ROOT/rtl/amp/prt_amp_swerling.sv" \
    "$ROOT/rtl/amp/prt_amp_gain.sv" \
    "$ROOT/rtl/amp/prt_amp_lane.sv" \
    "$ROOT/rtl/amp/prt_amp.sv" \
    "$ROOT/dv/unit/amp/tb_amp.sv" \
    "$ROOT/dv/unit/amp/tb_amp.cpp" > "$OUT/build.log" 2>&1 \
    || { cat "$OUT/build.log"; exit 1; }
  echo "build $B"
  "$OUT/Vtb_amp" +seed="$SEED" | tee "$OUT/run.log"
  grep -q ' 0 failed' "$OUT/run.log"
done
