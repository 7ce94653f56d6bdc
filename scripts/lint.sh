#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator -Wall and slang on each shipped build
# =============================================================================
# The six runs are independent, so they run side by side, and each log is
# printed in build order once all have ended.
set -uo pipefail
cd "$(dirname "$0")/.."
out=${BUILD:-build}/lint
mkdir -p "$out"

run() {
  local name=$1
  shift
  "$@" > "$out/$name.log" 2>&1
  echo $? > "$out/$name.rc"
}

builds=(d:ctm_top_d s:ctm_top_s pnr:ctm_top_d)
for build in "${builds[@]}"; do
  list=${build%%:*}
  top=${build##*:}
  rm -f "$out/verilator-$list.rc" "$out/slang-$list.rc"
  run "verilator-$list" verilator --lint-only -Wall -Irtl/common lint/verilator.vlt \
    -F "rtl/ctm_${list}.f" --top-module "$top" &
  run "slang-$list" slang -q --top "$top" -F "rtl/ctm_${list}.f" -Wextra --error-limit=50 &
done
wait

status=0
for build in "${builds[@]}"; do
  list=${build%%:*}
  top=${build##*:}
  for tool in verilator slang; do
    echo "lint: $tool ${list} (${top})"
    cat "$out/$tool-$list.log"
    if [[ $(cat "$out/$tool-$list.rc" 2> /dev/null) != 0 ]]; then
      echo "lint: $tool ${list} FAILED"
      status=1
    fi
  done
done

exit $status
