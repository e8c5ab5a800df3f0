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

# The equivalence check of the mutant stage reads the ASAP7 Liberty files of
# the flow that FLOW_HOME names.
lib_dir=${ASAP7_LIB_DIR:-${FLOW_HOME:-}/platforms/asap7/lib/NLDM}
if [ ! -d "$lib_dir" ]; then
  echo "missing ASAP7 libraries: set FLOW_HOME to the flow scripts' folder"
  status=1
fi
exit $status
