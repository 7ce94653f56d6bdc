#!/usr/bin/env bash
# =============================================================================
# gatesim.sh : PnR build netlist in Icarus Verilog with tb_gate
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
work=${GATESIM_RUN:-${BUILD:-$root/build}/gatesim}
dut=${GATE_DUT:-netlist}
netlist=${GATE_NETLIST:-${SYNTH_RUN:-${BUILD:-$root/build}/synth}/pnr/results/asap7/ctm_pnr/base/1_2_yosys.v}
max_clocks=${GATE_MAX_CLOCKS:-30000}
mkdir -p "$work"

# Stimulus and expected packets must match their generator
python3 dv/gate/gen_traffic.py "$work/traffic"
if ! diff -r -q "$work/traffic" dv/gate/traffic > /dev/null; then
  echo "gatesim: dv/gate/traffic differs from dv/gate/gen_traffic.py, regenerate it"
  exit 1
fi

# The netlist with the cell and macro models, the behavioral stand-in, or one
# unit netlist (GATE_UNIT) under clock and reset alone to size a run
bench=(dv/gate/tb_gate.v dv/gate/gate_axi_mem.v)
top=tb_gate
case "$dut" in
  netlist|unit)
    : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
    if [ ! -f "$netlist" ]; then
      echo "gatesim: no netlist at ${netlist}, run make synth or set GATE_NETLIST"
      exit 1
    fi
    cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
    sources=("$netlist" "$cells"/*RVT*.v "$cells/empty.v" syn/models/*.v)
    if [ "$dut" = unit ]; then
      bench=(-DGATE_UNIT="${GATE_UNIT:?GATE_UNIT names the unit}" dv/gate/tb_unit.v)
      top=tb_unit
    fi
    ;;
  loop)
    sources=(dv/gate/gate_loop.v)
    ;;
  *)
    echo "gatesim: GATE_DUT is netlist, loop or unit"
    exit 2
    ;;
esac

# Compile and run
echo "gatesim: ${dut} in ${work}"
/usr/bin/time -f "%e %M" -o "$work/compile.time" \
  iverilog -g2012 -o "$work/sim.vvp" -s "$top" -I dv/gate/traffic \
    "${bench[@]}" "${sources[@]}" > "$work/compile.log" 2>&1 || {
  tail -20 "$work/compile.log"
  exit 1
}
/usr/bin/time -f "%e %M" -o "$work/run.time" \
  vvp -n "$work/sim.vvp" +traffic=dv/gate/traffic +max_clocks="$max_clocks" \
  > "$work/run.log" 2>&1 || true
tail -5 "$work/run.log"
read -r compile_seconds compile_kbytes < <(tail -1 "$work/compile.time")
read -r seconds kbytes < <(tail -1 "$work/run.time")
echo "gatesim: compile ${compile_seconds} s, peak $((compile_kbytes / 1024)) MiB;" \
     "run ${seconds} s, peak $((kbytes / 1024)) MiB"
grep -q "^TEST PASSED" "$work/run.log"
