#!/usr/bin/env bash
# =============================================================================
# eqcheck.sh : routed netlists against the RTL with eqcheck
# =============================================================================
set -euo pipefail

out="${1:-build/eq}"
shift || true
units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  units=(prt_timing prt_agc prt_coarse prt_status prt_ingress prt_clutter
         prt_noise prt_group prt_amp prt_geom prt_host)
fi
root="$(pwd)"
synth="${SYNTH_DIR:-build/synth}"
pnr="${PNR_DIR:-build/pnr}"
build="${PNR_BUILD:-w}"
source tools/top_spec.sh

lib_dir="${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7/lib/NLDM"
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -1)")
done
libs+=("$lib_dir/fakeram7_64x256.lib" "$lib_dir/fakeram7_256x256.lib")

mkdir -p "$out"
grep -v 'macros/' rtl/prt_w.f | sed "s|^\([a-z]\)|$root/rtl/\1|" > "$out/files.f"
summary="$out/summary.txt"
: > "$summary"

status=0
for spec in "${units[@]}"; do
  top_spec "$spec"
  top="$spec_top"
  unit="$spec_name"
  name="$build"
  params=()
  for param in "${spec_params[@]}"; do
    params+=(-G "$param")
  done
  if [ ! -d "$synth/$name/$unit" ]; then
    if [ "$build" != w ]; then
      continue
    fi
    name=wm
  elif [ "$build" = m ]; then
    params+=(-G BUILD=1)
  fi
  routed="$pnr/$unit/results/asap7/$unit/base/6_final.v"
  if [ ! -f "$routed" ]; then
    echo "$unit: no routed netlist under $pnr" | tee -a "$summary"
    status=1
    continue
  fi

  # Inputs one folder below the working folder, copied, not linked
  work="$out/$unit"
  rm -rf "$work"
  mkdir -p "$work/in"
  cp "$routed" "$work/in/net.v"
  cp -r "$synth/$name/$unit/stages" "$work/in/stages"
  lib_args=()
  for lib in "${libs[@]}"; do
    lib_args+=(--lib "$lib")
  done
  gatesyn ref --top "$top" "${params[@]}" "${lib_args[@]}" -o "$work/in/ref.v" \
    --findings "$work/in/findings.txt" -f "$out/files.f" > "$work/ref.log" 2>&1 \
    || { echo "$unit: reference not written" | tee -a "$summary"; status=1; continue; }

  lib_list="$(printf "'%s', " "${libs[@]}")"

  # A module without a reset, such as the adder tree, is compared from any
  # power-up state
  reset_lines="reset: {i_rst_n: 0}
reset_cycles: 2"
  if ! grep -q -E 'input +i_rst_n;' "$work/in/net.v"; then
    reset_lines=""
  fi
  cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
$reset_lines
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: ${EQ_BUDGET:-900}
JOB

  rc=0
  (cd "$work" && eqcheck --config job.yaml > eqcheck.log 2>&1) || rc=$?
  case "$rc" in
    0) verdict=equivalent ;;
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    *) verdict="refused or failed ($rc)" ;;
  esac
  echo "$unit $name: $verdict" | tee -a "$summary"
  if [ "$rc" -ne 0 ]; then
    status=1
  fi
done
exit "$status"
