#!/bin/sh
# =============================================================================
# run.sh : generated tables and CORDIC rotation testbench
# =============================================================================
# Usage: RTL_DIR=rtl run.sh [BUILD_DIR]
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
RTL=${RTL_DIR:-rtl}
case $RTL in /*) ;; *) RTL=$ROOT/$RTL ;; esac
OUT=${1:-$ROOT/build/cov/tables}
mkdir -p "$OUT"
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$OUT" --top-module tb_tables_cov -I"$RTL/common" \
  "$RTL/common/prt_pkg.sv" \
  "$RTL/amp/prt_amp_swerling_rom.sv" \
  "$RTL/amp/prt_amp_cos_rom.sv" \
  "$RTL/common/prt_gauss_rom.sv" \
  "$RTL/common/prt_cordic_rot.sv" \
  "$RTL/common/prt_cordic_vec.sv" \
  "$ROOT/dv/unit/tables_cov/tb_tables_cov.sv" > "$OUT/build.log" 2>&1 \
  || { cat "$OUT/build.log"; exit 2; }
"$OUT/Vtb_tables_cov" | tee "$OUT/run.log"
grep -q '^[0-9]* passed, 0 failed' "$OUT/run.log"
