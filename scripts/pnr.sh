#!/usr/bin/env bash
# =============================================================================
# pnr.sh : OpenROAD flow layout of the PnR build unit by unit
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
run_home=${PNR_RUN:-${BUILD:-$root/build}/pnr}
units=${PNR_UNITS:-ctm_core_rd_mux ctm_egr ctm_egr:Pipe=1 ctm_ras ctm_csr ctm_ing ctm_ing:Pipe=1 \
  ctm_wr ctm_cnt ctm_sch ctm_rd ctm_rd:Pipe=1 ctm_adm ctm_qm ctm_bufm}
cores=${JOBS:-2}
steps=${PNR_STEPS:-synth floorplan place cts route finish}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$run_home"
run_home=$(cd "$run_home" && pwd)

source "$root/scripts/file_list.sh"

expanded=$(expand_list "$root/rtl/ctm_pnr.f")
files=$(awk '$1 == "file" { print $2 }' <<< "$expanded" | xargs realpath | tr '\n' ' ')
incdirs=$(awk '$1 == "incdir" { print $2 }' <<< "$expanded" | xargs realpath | sort -u | tr '\n' ' ')

# Content of the run, marked when the sources differ from the commit
commit=$(git rev-parse --short HEAD)
if [ -n "$(git status --porcelain -- rtl syn)" ]; then
  commit="$commit+"
fi

# A unit is a module name, with parameters after a colon (ctm_rd:Pipe=1),
# and runs in a folder named after both
status=0
labels=""
for entry in $units; do
  unit=${entry%%:*}
  params=""
  if [ "$entry" != "$unit" ]; then
    params=$(tr ',=' '  ' <<< "${entry#*:}")
  fi
  label=$(tr ':,=' '___' <<< "$entry")
  labels="$labels $label"
  work=$run_home/$label
  mkdir -p "$work"
  rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
  echo "$commit" > "$work/commit"

  # Synthesis, floorplan, placement, clock tree, routing and final reports
  echo "pnr: ${unit} in ${work}"
  if ! /usr/bin/time -f "%e %M" -o "$work/flow.time" \
       make -C "$FLOW_HOME" --no-print-directory \
         DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" CTM_BUILD=pnr \
         CTM_UNIT="$unit" CTM_UNIT_PARAMS="$params" NUM_CORES="$cores" \
         CTM_VERILOG_FILES="$files" CTM_INCLUDE_DIRS="$incdirs" \
         $steps > "$work/flow.log" 2>&1; then
    echo "pnr: ${unit} FAILED, see ${work}/flow.log"
    tail -20 "$work/flow.log"
    status=1
  fi
done

# Layout table
python3 "$root/scripts/pnr_report.py" "$run_home" $labels || status=1
exit $status
