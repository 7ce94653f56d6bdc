#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks for each build
# =============================================================================
# The builds are independent, so they run side by side, and each result is
# printed in build order once all have ended.
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
build_dir=${BUILD:-build}/elab
mkdir -p "$build_dir"
builds=(${ELAB_BUILDS:-d:ctm_top_d s:ctm_top_s pnr:ctm_top_d})

# Latches, loops, undriven and multiply driven nets fail the run; memories
# stay as memory cells because they become macros through the wrappers.
check() {
  local list=$1 top=$2 start
  start=$(date +%s)
  yosys -q -l "$build_dir/${list}.log" -p "
      read_slang -D SYNTHESIS --top $top -F rtl/ctm_${list}.f
      hierarchy -check -top $top
      proc
      opt_clean
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
      check -assert
    " > /dev/null 2>&1
  echo "$? $(( $(date +%s) - start ))" > "$build_dir/${list}.rc"
}

for build in "${builds[@]}"; do
  rm -f "$build_dir/${build%%:*}.rc"
  check "${build%%:*}" "${build##*:}" &
done
wait

status=0
for build in "${builds[@]}"; do
  list=${build%%:*}
  top=${build##*:}
  read -r rc seconds < "$build_dir/${list}.rc" 2> /dev/null || rc=1
  if [[ $rc -eq 0 ]]; then
    echo "elab: ${list} (${top}) clean, ${seconds:-0} s"
  else
    echo "elab: ${list} (${top}) FAILED, see $build_dir/${list}.log"
    grep -E "Warning|ERROR|Error" "$build_dir/${list}.log" | head -40
    status=1
  fi
done

exit $status
