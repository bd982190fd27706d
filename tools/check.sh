#!/usr/bin/env bash
# The simulator and the synthesis tool come with the machine image; fail when either is absent.
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
