#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh : netlist tests of the timing unit and the top in poppy
# =============================================================================
set -euo pipefail

kind="${1:?usage: gate_sim.sh timing|top OUT NETLIST [BUILD]}"
out="$2"
netlist="$3"
build="${4:-w}"
root="$(pwd)"
cells="${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7/verilog/stdcell"
limit="${GATE_TIMEOUT:-1800}"
jobs="${GATE_JOBS:-2}"
steps="${GATE_STEPS:-harness xcheck}"
opt_fast="${GATE_OPT_FAST:--O1}"
read -r -a extra_args <<< "${GATE_ARGS:-}"

[ -f "$netlist" ] || { echo "gate $kind: no netlist $netlist"; exit 1; }
mkdir -p "$out"
out="$(cd "$out" && pwd)"
case "$netlist" in
  /*) ;;
  *) netlist="$root/$netlist" ;;
esac

# Peak resident size of a step in kB, where GNU time is installed
measure() {
  local name="$1"
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f %M -o "$out/$name.peak" "$@"
  else
    "$@"
  fi
}

peak() {
  [ -f "$out/$1.peak" ] && echo ", peak $(tail -1 "$out/$1.peak") kB"
}

# =============================================================================
# Timing unit smoke test, from X
# =============================================================================

if [ "$kind" = timing ]; then
  {
    echo "$root/rtl/common/prt_pkg.sv"
    ls "$cells"/asap7sc7p5t_*_RVT_*.v
    echo "$cells/empty.v"
    echo "$netlist"
    echo "$root/dv/gate/prt_timing_xcheck.sv"
    echo "$root/dv/unit/timing/tb_timing.sv"
  } > "$out/files.f"

  # Registers start at X, so any control state that reset misses shows up
  status=0
  timeout "$limit" poppy sim -f "$out/files.f" --top tb_timing \
    --seed 1 -nospecify > "$out/sim.log" 2>&1 || status=1
  tail -3 "$out/sim.log"
  grep -q ' 0 failed' "$out/sim.log" || status=1
  exit "$status"
fi
[ "$kind" = top ] || { echo "gate: unknown check $kind"; exit 1; }

# =============================================================================
# Top netlist: one harness test, then the X check
# =============================================================================

case "$build" in
  w) build_value=0 ;;
  m) build_value=1 ;;
  *) echo "gate top: unknown build $build"; exit 1 ;;
esac
test_case="${GATE_TEST:-coarse_d0}"
seed="$(awk -v name="top_${test_case}_$build" '$1 == name { print $5 }' dv/tests/tests.txt)"
[ -n "$seed" ] || { echo "gate top: top_${test_case}_$build is not in the test list"; exit 1; }

{
  ls "$cells"/asap7sc7p5t_*_RVT_*.v
  echo "$cells/empty.v"
  # Both builds take their sources from the build W list
  sed -n "s|^macros/|$root/rtl/macros/|p" rtl/prt_w.f
  echo "$netlist"
} > "$out/netlist.f"

# Harness build in the Verilator-compatible mode, without internal probes
status=0
if [[ " $steps " == *" harness "* ]]; then
  start=$SECONDS
  measure build timeout "$limit" poppy verilate --cc --exe --build -j "$jobs" --assert \
    --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
    "${extra_args[@]}" --top-module prt_top --Mdir "$out/obj" -o sim \
    -CFLAGS "-std=c++17 -I$root/dv/model -I$root/sw -DPRT_BUILD=$build_value -DPRT_GATE" \
    -MAKEFLAGS "-j$jobs OPT_FAST=$opt_fast" -f "$out/netlist.f" \
    "$root"/dv/tb/tb_*.cpp "$root"/dv/model/prt_*.cpp > "$out/build.log" 2>&1 || status=1
  echo "gate top $build: harness built in $((SECONDS - start)) s$(peak build)"

  if [ "$status" -eq 0 ] && [ -x "$out/obj/sim" ]; then
    start=$SECONDS
    (cd "$out" && measure test timeout "$limit" ./obj/sim "+test=$test_case" "+seed=$seed" \
      +verilator+rand+reset+2 "+verilator+seed+$seed") > "$out/test.log" 2>&1 || status=1
    echo "gate top $build: $test_case ran in $((SECONDS - start)) s$(peak test)"
    grep -E '^(PASS|FAIL|ERROR)' "$out/test.log" | head -5 || true
    grep -q "^PASS $test_case" "$out/test.log" || status=1
  else
    echo "gate top $build: harness build failed, see $out/build.log"
    status=1
  fi
else
  echo "gate top $build: $test_case not run (GATE_STEPS)"
fi

# Four-state run from X with inputs idle and a read after reset
if [[ " $steps " != *" xcheck "* ]]; then
  echo "gate top $build: X check not run (GATE_STEPS)"
  exit "$status"
fi
{
  echo "$root/rtl/common/prt_pkg.sv"
  cat "$out/netlist.f"
  echo "$root/dv/gate/tb_top_xcheck.sv"
} > "$out/xcheck.f"
start=$SECONDS
measure xcheck timeout "$limit" poppy sim -f "$out/xcheck.f" --top tb_top_xcheck \
  --seed 1 -nospecify > "$out/xcheck.log" 2>&1 || status=1
echo "gate top $build: X check ran in $((SECONDS - start)) s$(peak xcheck)"
grep -E '^(ERROR|top x-check)' "$out/xcheck.log" | head -5 || true
grep -q '^top x-check: .* 0 failed$' "$out/xcheck.log" || status=1
exit "$status"
