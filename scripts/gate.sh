#!/usr/bin/env bash
# Usage: gate.sh
set -euo pipefail
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
netlist=build/gate/synth/netlist.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Every run synthesizes the RTL under test into a folder of its own, apart
# from make synth. A netlist that misses timing still runs, because make
# synth judges the timing.
rm -rf build/gate
mkdir -p build/gate
SYNTH_OUT=build/gate/synth syn/synth.sh slx_top rtl/top.f W=128 NUM_CORES=1 || [[ -s $netlist ]]

# The non-reset flop comes from dv/gate instead of the stock library.
awk '/^module DFFHQx4_ASAP7_75t_R /{skip=1} !skip{print} /^endmodule/{skip=0}' \
  "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v >build/gate/seq_cells.v

iverilog -g2012 -o build/gate/tb.vvp -s tb_slx_gate dv/gate/tb_slx_gate.sv "$netlist" \
  dv/gate/slx_gate_flop.v build/gate/seq_cells.v "$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v \
  "$cells"/empty.v 2>build/gate/iverilog.log || {
  tail -n 20 build/gate/iverilog.log
  exit 1
}

# RUNS
# Reset and configuration from X, then the job from two random power-up states.
vvp -n build/gate/tb.vvp +reset_only | tee build/gate/reset.log
vvp -n build/gate/tb.vvp +power_up_random=0 | tee build/gate/job0.log
vvp -n build/gate/tb.vvp +power_up_random=7 | tee build/gate/job7.log
for run in reset job0 job7; do
  grep -q '^1 passed, 0 failed' build/gate/$run.log
done
