#!/usr/bin/env bash
# =============================================================================
# synth.sh : OpenROAD flow synthesis and OpenSTA timing per build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
run_home=${SYNTH_RUN:-${BUILD:-$root/build}/synth}
builds=${SYNTH_BUILDS:-pnr s d}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$run_home"
run_home=$(cd "$run_home" && pwd)

source "$root/scripts/file_list.sh"

# -----------------------------------------------------------------------------
# One run: synthesis, timing, timing after buffering
# -----------------------------------------------------------------------------
# Arguments are the label, the work folder, the flow's design nickname, the
# top module and the constraints, then extra flow variables.
status=0
run_one() {
  local label=$1 work=$2 nickname=$3 top=$4 sdc=$5
  shift 5
  mkdir -p "$work"
  rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
  echo "$commit" > "$work/commit"

  echo "synth: ${label} (${top}) in ${work}"
  if ! /usr/bin/time -f "%e %M" -o "$work/synth.time" \
       make -C "$FLOW_HOME" --no-print-directory \
         DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="${JOBS:-2}" "$@" \
         CTM_VERILOG_FILES="$files" CTM_INCLUDE_DIRS="$incdirs" \
         synth > "$work/flow.log" 2>&1; then
    echo "synth: ${label} FAILED, see ${work}/flow.log"
    tail -20 "$work/flow.log"
    status=1
    return
  fi

  local netlist odb
  netlist=$(ls "$work"/results/asap7/"$nickname"/base/1_2_yosys.v)
  if ! /usr/bin/time -f "%e %M" -o "$work/sta.time" \
       env CTM_NETLIST="$netlist" CTM_TOP="$top" CTM_REPORT="$work/timing.rpt" \
         CTM_SDC="$sdc" CTM_SYN_DIR="$root/syn" PLATFORM_DIR="$FLOW_HOME/platforms/asap7" \
         sta -no_init -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1; then
    echo "synth: ${label} timing FAILED, see ${work}/sta.log"
    tail -20 "$work/sta.log"
    status=1
    return
  fi

  odb=$(ls "$work"/results/asap7/"$nickname"/base/1_synth.odb)
  if ! /usr/bin/time -f "%e %M" -o "$work/repair.time" \
       env CTM_ODB="$odb" CTM_REPORT="$work/timing_buffered.rpt" \
         CTM_SDC="$sdc" CTM_SYN_DIR="$root/syn" PLATFORM_DIR="$FLOW_HOME/platforms/asap7" \
         openroad -no_init -exit "$root/syn/repair.tcl" > "$work/repair.log" 2>&1; then
    echo "synth: ${label} buffered timing FAILED, see ${work}/repair.log"
    tail -20 "$work/repair.log"
    status=1
  fi
}

# Content of the runs, marked when the sources differ from the commit
commit=$(git rev-parse --short HEAD)
if [ -n "$(git status --porcelain -- rtl syn)" ]; then
  commit="$commit+"
fi

# -----------------------------------------------------------------------------
# Units of build PnR alone
# -----------------------------------------------------------------------------
# SYNTH_UNITS names modules of build PnR to run alone instead of the builds,
# with parameters after a colon as in make pnr (ctm_ram_1r1w:Depth=512,Width=64).
# A unit is synthesized flat and timed against syn/unit.sdc.
if [ -n "${SYNTH_UNITS:-}" ]; then
  expanded=$(expand_list "$root/rtl/ctm_pnr.f")
  files=$(awk '$1 == "file" { print $2 }' <<< "$expanded" | xargs realpath | tr '\n' ' ')
  incdirs=$(awk '$1 == "incdir" { print $2 }' <<< "$expanded" | xargs realpath | sort -u | tr '\n' ' ')
  labels=""
  for entry in $SYNTH_UNITS; do
    unit=${entry%%:*}
    params=""
    if [ "$entry" != "$unit" ]; then
      params=$(tr ',=' '  ' <<< "${entry#*:}")
    fi
    label=unit_$(tr ':,=' '___' <<< "$entry")
    labels="$labels $label"
    run_one "$label" "$run_home/$label" "ctm_pnr_$unit" "$unit" "$root/syn/unit.sdc" \
      CTM_BUILD=pnr CTM_UNIT="$unit" CTM_UNIT_PARAMS="$params"
  done
  python3 "$root/syn/report.py" --units "$run_home" $labels || status=1
  exit $status
fi

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
for build in $builds; do
  top=ctm_top_s
  [ "$build" != s ] && top=ctm_top_d
  expanded=$(expand_list "$root/rtl/ctm_${build}.f")
  files=$(awk '$1 == "file" { print $2 }' <<< "$expanded" | xargs realpath | tr '\n' ' ')
  incdirs=$(awk '$1 == "incdir" { print $2 }' <<< "$expanded" | xargs realpath | tr '\n' ' ')
  run_one "$build" "$run_home/$build" "ctm_$build" "$top" "$root/syn/constraints.sdc" \
    CTM_BUILD="$build"
done

# Report
python3 "$root/syn/report.py" "$run_home" $builds || status=1
exit $status
