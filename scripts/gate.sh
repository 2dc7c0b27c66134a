#!/usr/bin/env bash
# Usage: gate.sh
set -euo pipefail
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
netlist=build/synth/slx_top_W128_NUM_CORES1/netlist.v
[[ -s $netlist ]] || syn/synth.sh slx_top rtl/top.f W=128 NUM_CORES=1 || [[ -s $netlist ]]
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p build/gate

iverilog -g2012 -o build/gate/tb.vvp -s tb_slx_gate dv/gate/tb_slx_gate.sv "$netlist" \
  "$cells"/*RVT*.v "$cells"/empty.v 2>build/gate/iverilog.log || {
  tail -n 20 build/gate/iverilog.log
  exit 1
}
vvp -n build/gate/tb.vvp | tee build/gate/run.log
grep -q '^1 passed, 0 failed' build/gate/run.log
