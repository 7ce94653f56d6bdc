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

# File list to plain paths, nested lists relative to their own folder
expand_list() {
  local list=$1 dir line
  dir=$(dirname "$list")
  while read -r line; do
    case "$line" in
      ""|//*) ;;
      +incdir+*) echo "incdir $dir/${line#+incdir+}" ;;
      "-F "*) expand_list "$dir/${line#-F }" ;;
      *) echo "file $dir/$line" ;;
    esac
  done < "$list"
}

status=0
for build in $builds; do
  top=ctm_top_s
  [ "$build" != s ] && top=ctm_top_d
  work=$run_home/$build
  mkdir -p "$work"
  expanded=$(expand_list "$root/rtl/ctm_${build}.f")
  files=$(awk '$1 == "file" { print $2 }' <<< "$expanded" | xargs realpath | tr '\n' ' ')
  incdirs=$(awk '$1 == "incdir" { print $2 }' <<< "$expanded" | xargs realpath | tr '\n' ' ')

  # Synthesis
  echo "synth: ${build} (${top}) in ${work}"
  rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
  if ! /usr/bin/time -f "%e %M" -o "$work/synth.time" \
       make -C "$FLOW_HOME" --no-print-directory \
         DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" CTM_BUILD="$build" \
         CTM_VERILOG_FILES="$files" CTM_INCLUDE_DIRS="$incdirs" \
         synth > "$work/flow.log" 2>&1; then
    echo "synth: ${build} FAILED, see ${work}/flow.log"
    tail -20 "$work/flow.log"
    status=1
    continue
  fi

  # Timing
  netlist=$(ls "$work"/results/asap7/ctm_"$build"/base/1_2_yosys.v)
  if ! /usr/bin/time -f "%e %M" -o "$work/sta.time" \
       env CTM_NETLIST="$netlist" CTM_TOP="$top" CTM_REPORT="$work/timing.rpt" \
         CTM_SYN_DIR="$root/syn" PLATFORM_DIR="$FLOW_HOME/platforms/asap7" \
         sta -no_init -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1; then
    echo "synth: ${build} timing FAILED, see ${work}/sta.log"
    tail -20 "$work/sta.log"
    status=1
    continue
  fi

  # Timing after buffering
  odb=$(ls "$work"/results/asap7/ctm_"$build"/base/1_synth.odb)
  if ! /usr/bin/time -f "%e %M" -o "$work/repair.time" \
       env CTM_ODB="$odb" CTM_REPORT="$work/timing_buffered.rpt" \
         CTM_SYN_DIR="$root/syn" PLATFORM_DIR="$FLOW_HOME/platforms/asap7" \
         openroad -no_init -exit "$root/syn/repair.tcl" > "$work/repair.log" 2>&1; then
    echo "synth: ${build} buffered timing FAILED, see ${work}/repair.log"
    tail -20 "$work/repair.log"
    status=1
    continue
  fi
done

# Report
python3 "$root/syn/report.py" "$run_home" $builds || status=1
exit $status
