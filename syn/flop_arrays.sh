#!/usr/bin/env bash
# =============================================================================
# flop_arrays.sh : arrays left in flops per build, from Yosys elaboration
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
builds=${1:-pnr s d}
min_bits=${2:-3072}
work=${BUILD:-$root/build}/flop_arrays
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$work"

source "$root/scripts/file_list.sh"

# Macros are read as library cells, as in the flow
macros=""
blackboxes=""
for macro in $(cat syn/macros.txt); do
  macros="$macros read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib;"
  blackboxes="$blackboxes --blackboxed-module $macro"
done

for build in $builds; do
  top=ctm_top_d
  [ "$build" = s ] && top=ctm_top_s
  files=$(expand_list "rtl/ctm_${build}.f" | awk '$1 == "file" { print $2 }' | xargs realpath | tr '\n' ' ')
  slang="read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions"
  slang="$slang --top $top -I rtl/common -D CTM_RAM_MACROS $blackboxes $files"
  passes="hierarchy -top $top; proc; opt_clean; select -set arrays t:\$*dff* t:\$mem*"
  yosys -m slang -q -l "$work/$build.log" \
    -p "$macros $slang; $passes; write_rtlil -selected $work/$build.il" > /dev/null
  echo "== Build ${build^^} ($top), arrays and registers of ${min_bits} bits or more"
  python3 syn/flop_arrays.py "$work/$build.il" "$min_bits"
done
