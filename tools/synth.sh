#!/usr/bin/env bash
# =============================================================================
# synth.sh : full-size synthesis and timing of both builds with gatesyn
# =============================================================================
set -euo pipefail

out="${1:-build/synth}"
threads="${THREADS:-$(nproc)}"
lib_dir="${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7/lib/NLDM"
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  libs+=(--lib "$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -1)")
done
libs+=(--lib "$lib_dir/fakeram7_64x256.lib" --lib "$lib_dir/fakeram7_256x256.lib")

status=0
for build in w m; do
  mkdir -p "$out/$build"

  # Synthesis reads the macro from Liberty, not the simulation model
  grep -v 'macros/' rtl/prt_w.f | sed 's|^\([a-z]\)|rtl/\1|' > "$out/$build/files.f"
  params=()
  if [ "$build" = m ]; then
    params=(-G BUILD=1)
  fi

  gatesyn --top prt_top "${params[@]}" "${libs[@]}" --threads "$threads" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
    --dont-use 'ICG*' --sdc syn/prt_top_pre.sdc --same-polarity \
    --stat "$out/$build/cells.txt" -o "$out/$build/prt_top.v" \
    -f "$out/$build/files.f" > "$out/$build/synth.log" 2>&1 || status=1

  grep -E 'FLOW-040|FLOW-046|Error' "$out/$build/synth.log" || true
  grep -q 'FLOW-040.* is met' "$out/$build/synth.log" || status=1
done
exit "$status"
