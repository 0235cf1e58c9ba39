#!/bin/bash
# =============================================================================
# run.sh : build and run the tap bank unit testbench
# =============================================================================
# Usage: run.sh [BUILD_DIR] [w|m|both] [seed]
# RTL_DIR selects the RTL root and VERILATOR_CMD the simulator front end.
# Exit status: 0 all cases passed, 1 a case failed, 2 build error or crash.

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=$(mkdir -p "${1:-$ROOT/build/dv2/taps}" && cd "${1:-$ROOT/build/dv2/taps}" && pwd)
BUILDS=${2:-both}
SEED=${3:-1}
RTL=${RTL_DIR:-rtl}
case $RTL in /*) ;; *) RTL=$ROOT/$RTL ;; esac
VERILATOR=${VERILATOR_CMD:-verilator}
[ "$BUILDS" = both ] && BUILDS="w m"

status=0
for BUILD_NAME in $BUILDS; do
  case $BUILD_NAME in
    w) BUILD_VALUE=0 ;;
    m) BUILD_VALUE=1 ;;
    *) echo "unknown build $BUILD_NAME" >&2; exit 2 ;;
  esac
  DIR=$OUT/$BUILD_NAME
  mkdir -p "$DIR"
  # shellcheck disable=SC2086
  if ! $VERILATOR --cc --exe --build --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique \
      -Mdir "$DIR" --top-module prt_taps -GBUILD=$BUILD_VALUE -I"$RTL/common" \
      -CFLAGS "-O1 -std=c++17 -DTAPS_BUILD_M=$BUILD_VALUE" -MAKEFLAGS -j2 \
      "$RTL/common/prt_pkg.sv" \
      "$RTL/macros/fakeram7_256x256.sv" \
      "$RTL/common/prt_ram_sp.sv" \
      "$RTL/taps/prt_taps_pkg.sv" \
      "$RTL/taps/prt_window.sv" \
      "$RTL/taps/prt_tap_shadow.sv" \
      "$RTL/taps/prt_tap_prefetch.sv" \
      "$RTL/taps/prt_tap_mac.sv" \
      "$RTL/taps/prt_tap_tree.sv" \
      "$RTL/taps/prt_taps.sv" \
      "$ROOT/dv/unit/taps/tb_taps.cpp" > "$DIR/build.log" 2>&1; then
    tail -n 30 "$DIR/build.log"
    echo "build $BUILD_NAME failed"
    exit 2
  fi
  "$DIR/Vprt_taps" +seed="$SEED" +verilator+rand+reset+2 +verilator+seed+"$SEED" \
    > "$DIR/run.log" 2>&1
  rc=$?
  cat "$DIR/run.log"
  if [ $rc -gt 1 ] || ! grep -Eq '^[0-9]+ passed, [0-9]+ failed$' "$DIR/run.log"; then
    echo "build $BUILD_NAME: testbench crashed (status $rc)"
    exit 2
  fi
  [ $rc -ne 0 ] && status=1
done
exit $status
