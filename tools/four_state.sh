#!/usr/bin/env bash
# =============================================================================
# four_state.sh : one testbench in poppy in four states
# =============================================================================
set -euo pipefail

usage="usage: four_state.sh check FILES.f TOP [NAME=VALUE]... | run FILES.f TOP SEED [NAME=VALUE|+PLUSARG]..."
mode="${1:?$usage}"
files="${2:?$usage}"
top="${3:?$usage}"
shift 3

case "$mode" in
  check) options=(--lint-only) ;;
  run)
    seed="${1:?$usage}"
    shift
    options=(--seed "$seed")
    ;;
  *) echo "$usage"; exit 1 ;;
esac

# Parameters of the top, and plusargs for the run
for word in "$@"; do
  case "$word" in
    +*) if [ "$mode" = run ]; then options+=("$word"); fi ;;
    *=*) options+=(-G "$word") ;;
    *) echo "four_state: unknown argument $word"; exit 1 ;;
  esac
done

exec poppy sim -f "$files" --top "$top" "${options[@]}"
