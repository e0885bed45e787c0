#!/usr/bin/env bash
# Fail unless the team's simulator and synthesis tool are on the machine
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" > /dev/null || { echo "missing $tool"; exit 1; }
  echo "found $tool: $("$tool" --version 2>&1 | head -n 1)"
done
