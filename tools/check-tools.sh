#!/usr/bin/env bash
# ============================================================================
# check-tools.sh  Fail when a tool the checks call is missing
# ============================================================================
set -u
status=0
for c in gatesyn poppy eqcheck; do
  if ! command -v "$c" >/dev/null 2>&1; then
    echo "missing tool: $c"
    status=1
  fi
done
exit $status
