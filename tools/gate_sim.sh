#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh : timing unit smoke test on its netlist in poppy
# =============================================================================
set -euo pipefail

out="${1:-build/gate}"
netlist="${2:-build/synth/wm/prt_timing/prt_timing.v}"
root="$(pwd)"
cells="${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7/verilog/stdcell"

mkdir -p "$out"
{
  echo "$root/rtl/common/prt_pkg.sv"
  ls "$cells"/asap7sc7p5t_*_RVT_*.v
  echo "$cells/empty.v"
  echo "$root/$netlist"
  echo "$root/dv/gate/prt_timing_xcheck.sv"
  echo "$root/dv/unit/timing/tb_timing.sv"
} > "$out/files.f"

# Registers start at X, so any control state that reset misses shows up
status=0
timeout "${GATE_TIMEOUT:-600}" poppy sim -f "$out/files.f" --top tb_timing \
  --seed 1 -nospecify > "$out/sim.log" 2>&1 || status=1
tail -3 "$out/sim.log"
grep -q ' 0 failed' "$out/sim.log" || status=1
exit "$status"
