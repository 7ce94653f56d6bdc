#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks for each build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
build_dir=${BUILD:-build}/elab
mkdir -p "$build_dir"
status=0

for build in ${ELAB_BUILDS:-d:ctm_top_d s:ctm_top_s pnr:ctm_top_d}; do
  list=${build%%:*}
  top=${build##*:}
  log="$build_dir/${list}.log"
  # Latches, loops, undriven and multiply driven nets fail the run; memories
  # stay as memory cells because they become macros through the wrappers.
  if yosys -q -l "$log" -p "
      read_slang -D SYNTHESIS --top $top -F rtl/ctm_${list}.f
      hierarchy -check -top $top
      proc
      opt_clean
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
      check -assert
    " > /dev/null 2>&1; then
    echo "elab: ${list} (${top}) clean"
  else
    echo "elab: ${list} (${top}) FAILED, see ${log}"
    grep -E "Warning|ERROR|Error" "$log" | head -40 || true
    status=1
  fi
done

exit $status
