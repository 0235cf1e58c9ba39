#!/usr/bin/env bash
# =============================================================================
# synth.sh : full-size synthesis and timing of both builds with gatesyn
# =============================================================================
set -euo pipefail

out="${1:-build/synth}"
shift || true
tops=("$@")
if [ "${#tops[@]}" -eq 0 ]; then
  # Every unit that the top instantiates, then the top
  mapfile -t tops < <(sed -n 's/^  \(prt_[a-z_]*\) \(#(\|u_\).*/\1/p' rtl/prt_top.sv)
  tops+=(prt_top)
fi
threads="${THREADS:-4}"
root="$(pwd)"
source tools/top_spec.sh

# Slow corner, regular threshold, macros last
lib_dir="${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7/lib/NLDM"
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -1)")
done
libs+=("$lib_dir/fakeram7_64x256.lib" "$lib_dir/fakeram7_256x256.lib")

mkdir -p "$out"
rm -f "$out/failing.txt"
sed "s|^\([a-z]\)|$root/rtl/\1|" rtl/prt_w.f > "$out/files.f"
summary="$out/summary.txt"
printf '%-16s %-5s %8s %10s %10s %10s\n' top build cells area slack estimate \
  > "$summary"

status=0
for spec in "${tops[@]}"; do
  top_spec "$spec"
  top="$spec_top"
  params="$(IFS=,; echo "${spec_params[*]:--}")"
  source_file="$(grep -l -E "^module $top\b" rtl/*.sv rtl/*/*.sv | head -1)"
  builds=(-)
  if grep -q 'build_e BUILD' "$source_file"; then
    builds=()
    for name in ${SYNTH_BUILDS:-w m}; do
      case "$name" in
        w) builds+=(0) ;;
        m) builds+=(1) ;;
        *) echo "unknown build $name in SYNTH_BUILDS"; exit 1 ;;
      esac
    done
  fi

  for build in "${builds[@]}"; do
    case "$build" in
      0) name=w ;;
      1) name=m ;;
      *) name=wm ;;
    esac
    if [ "$top" = prt_top ]; then
      sdc=syn/prt_top_pre.sdc
    else
      sdc=syn/prt_unit_pre.sdc
    fi
    dir="$out/$name/$spec_name"
    mkdir -p "$dir"

    log="$dir/synth.log"
    timeout "${SYNTH_TIMEOUT:-5400}" gatesyn tools/synth.tcl "$top" "$spec_name" \
      "$params" "$build" "$dir" "$out/files.f" "$sdc" "$threads" "${libs[@]}" \
      > "$log" 2>&1 \
      || { echo "$spec_name $name: synthesis failed"; grep -E 'ERROR' "$log" | head; status=1; continue; }

    # Figures from the reports
    cells="$(sed -n 's/.*FLOW-040\] \([0-9]*\) cells.*/\1/p' "$log")"
    area="$(sed -n 's/.*FLOW-040\].*area \([0-9.]*\);.*/\1/p' "$log")"
    slack="$(sed -n 's/^worst slack \(.*\)/\1/p' "$log")"
    estimate="$(sed -n 's/.*FLOW-040\].* \(met\|missed\) \(by\|with\) \([0-9]*\) ps.*/\1 \3/p' "$log" | tr ' ' ':')"
    printf '%-16s %-5s %8s %10s %10s %10s\n' "$spec_name" "$name" "$cells" "$area" \
      "$slack" "$estimate" >> "$summary"
    sed -n '/^@@ failing/,/^@@ worst/p' "$log" | grep '^Endpoint' | head -20 \
      | sed "s/^/$spec_name $name: /" >> "$out/failing.txt" || true

    # The estimate with layout buffering decides, the unbuffered slack is listed
    if ! grep -q 'FLOW-040.* is met' "$log"; then
      status=1
    fi
  done
done

cat "$summary"
exit "$status"
