# =============================================================================
# top_spec.sh : top, parameter overrides and build name of an argument
# =============================================================================

# A top may carry overrides, TOP:NAME=VALUE[,NAME=VALUE], and is then built
# under a name of its own, the top followed by the first letter of each
# parameter and its value (prt_taps:COPIES=1 is prt_taps_c1).
top_spec() {
  spec_top="${1%%:*}"
  spec_name="$spec_top"
  spec_params=()
  if [ "$1" != "$spec_top" ]; then
    IFS=, read -r -a spec_params <<< "${1#*:}"
  fi
  local param letter
  for param in "${spec_params[@]}"; do
    letter="${param:0:1}"
    spec_name+="_${letter,,}${param#*=}"
  done
}
