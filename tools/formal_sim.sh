#!/usr/bin/env bash
# =============================================================================
# formal_sim.sh : proof properties as concurrent SVA in poppy
# =============================================================================
set -uo pipefail

out="${1:-build/formal/sim}"
shift || true
jobs=("$@")
if [ "${#jobs[@]}" -eq 0 ]; then
  for sby in formal/*.sby; do
    jobs+=("$(basename "$sby" .sby)")
  done
fi

mkdir -p "$out"
passed=0
failed=0

for job in "${jobs[@]}"; do
  list="$out/$job.f"

  # Sources of the proof, with the real RAM wrapper and its macro models in
  # place of the RAM abstraction
  sed -n '/^\[files\]/,/^\[/p' "formal/$job.sby" | grep -v '^\[' | grep -v '^$' |
    while read -r file; do
      if [ "$file" = "formal/fv_ram_sp.sv" ]; then
        echo "rtl/common/prt_ram_sp.sv"
        ls rtl/macros/*.sv
      else
        echo "$file"
      fi
    done > "$list"
  echo "formal/tb_formal.sv" >> "$list"

  status=PASS
  timeout "${FORMAL_SIM_TIMEOUT:-300}" poppy sim -f "$list" --top tb_formal \
    -D HARNESS="fv_$job" --seed "${FORMAL_SIM_SEED:-1}" > "$out/$job.log" 2>&1 || status=FAIL
  grep -q 'random stimulus done' "$out/$job.log" || status=FAIL

  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-12s %s\n' "$job" "$status"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
