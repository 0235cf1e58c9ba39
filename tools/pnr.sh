#!/usr/bin/env bash
# =============================================================================
# pnr.sh : layout of each unit with laypnr under the stock flow
# =============================================================================
set -euo pipefail

out="${1:-build/pnr}"
shift || true
units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  units=(prt_timing prt_agc prt_coarse prt_status prt_ingress prt_clutter
         prt_noise prt_group prt_amp prt_geom prt_host)
fi
root="$(pwd)"
synth="${SYNTH_DIR:-build/synth}"
cores="${NUM_CORES:-4}"
build="${PNR_BUILD:-w}"
router="$(command -v laypnr)"
source tools/top_spec.sh

mkdir -p "$out"
summary="$out/summary.txt"
printf '%-16s %-5s %8s %6s %6s %6s %9s %9s %9s %9s\n' unit build cells drc \
  open nodelay wc_setup wc_hold bc_setup bc_hold > "$summary"

status=0
for spec in "${units[@]}"; do
  top_spec "$spec"
  unit="$spec_name"
  netlist="$synth/$build/$unit/$unit.v"
  name="$build"
  if [ ! -f "$netlist" ]; then
    # A unit without a build parameter is laid out once, with build W
    if [ "$build" != w ]; then
      continue
    fi
    netlist="$synth/wm/$unit/$unit.v"
    name=wm
  fi
  if [ ! -f "$netlist" ]; then
    echo "$unit: no synthesized netlist under $synth"
    status=1
    continue
  fi

  work="$root/$out/$unit"
  mkdir -p "$work"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
        DESIGN_NAME="$unit" WORK_HOME="$work" OPENROAD_EXE="$router"
        SYNTH_NETLIST_FILES="$root/$netlist" NUM_CORES="$cores")

  # Layout to GDS
  if ! timeout "${PNR_TIMEOUT:-14400}" "${flow[@]}" > "$work/flow.log" 2>&1; then
    echo "$unit: layout flow failed, see $work/flow.log"
    status=1
    continue
  fi

  # Sign-off figures at both corners
  "${flow[@]}" run RUN_SCRIPT="$root/syn/signoff.tcl" \
    RUN_LOG_NAME_STEM=signoff > "$work/signoff.log" 2>&1 || true
  logs="$work/logs/asap7/$unit/base"
  drc="$(python3 -c "import json; print(json.load(open('$logs/5_2_route.json'))['detailedroute__route__drc_errors'])" 2>/dev/null || echo '?')"
  cells="$(python3 -c "import json; print(json.load(open('$logs/6_report.json'))['finish__design__instance__count__stdcell'])" 2>/dev/null || echo '?')"
  open_nets="$(sed -n 's/^signoff unrouted \([0-9]*\)/\1/p' "$work/signoff.log")"
  undelayed="$(sed -n 's/^signoff undelayed \([0-9]*\)/\1/p' "$work/signoff.log")"
  read -r wc_setup wc_hold < <(sed -n 's/^signoff corner WC setup \(.*\) hold \(.*\)/\1 \2/p' "$work/signoff.log")
  read -r bc_setup bc_hold < <(sed -n 's/^signoff corner BC setup \(.*\) hold \(.*\)/\1 \2/p' "$work/signoff.log")
  printf '%-16s %-5s %8s %6s %6s %6s %9s %9s %9s %9s\n' "$unit" "$name" "$cells" \
    "$drc" "${open_nets:-?}" "${undelayed:-?}" "${wc_setup:-?}" "${wc_hold:-?}" \
    "${bc_setup:-?}" "${bc_hold:-?}" >> "$summary"

  # Stage databases take up to 3 GB a unit, and those of both builds
  # filled the disk, so only the final views are kept.
  find "$work/results" \( -name '*.odb' -o -name '6_1_merged.gds' \
    -o -name route.guide \) -delete

  # A figure that is missing or not a number fails like a negative one
  slack_ok=1
  for value in "${wc_setup:-x}" "${wc_hold:-x}" "${bc_setup:-x}" "${bc_hold:-x}"; do
    if ! [[ "$value" =~ ^[+]?[0-9]+(\.[0-9]+)?$ ]]; then
      slack_ok=0
    fi
  done
  if [ "$drc" != 0 ] || [ "${open_nets:-x}" != 0 ] || [ "${undelayed:-x}" != 0 ] \
    || [ "$slack_ok" != 1 ]; then
    echo "$unit $name: layout misses its checks"
    status=1
  fi
done

cat "$summary"
exit "$status"
