#!/bin/sh
# =============================================================================
# run.sh : AGC gain selection testbench
# =============================================================================
# Usage: RTL_DIR=rtl run.sh [BUILD_DIR]
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
RTL=${RTL_DIR:-rtl}
case $RTL in /*) ;; *) RTL=$ROOT/$RTL ;; esac
OUT=${1:-$ROOT/build/cov/agc_cov}
mkdir -p "$OUT"
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_agc_cov -I"$RTL/common" \
  "$RTL/common/prt_pkg.sv" \
  "$RTL/agc/prt_agc.sv" \
  "$ROOT/dv/unit/agc_cov/tb_agc_cov.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 2; }
"$OUT/Vtb_agc_cov" | tee "$OUT/run.log"
grep -q '^[0-9]* passed, 0 failed' "$OUT/run.log"
