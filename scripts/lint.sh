#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator -Wall and slang on each shipped build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
status=0

for build in d:ctm_top_d s:ctm_top_s pnr:ctm_top_d; do
  list=${build%%:*}
  top=${build##*:}
  echo "lint: verilator ${list} (${top})"
  if ! verilator --lint-only -Wall -Irtl/common lint/verilator.vlt \
       -F "rtl/ctm_${list}.f" --top-module "$top"; then
    status=1
  fi
  echo "lint: slang ${list} (${top})"
  if ! slang -q --top "$top" -F "rtl/ctm_${list}.f" -Wextra --error-limit=50; then
    status=1
  fi
done

exit $status
