#!/usr/bin/env bash
# =============================================================================
# require.sh : fail unless the team's tools are installed
# =============================================================================
set -euo pipefail

for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    exit 1
  fi
done
