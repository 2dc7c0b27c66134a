#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: syn/synth.sh TOP FILELIST... [PARAM=VALUE ...]" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

top=$1
shift
lists=()
params=()
settings=""
name=$top
for arg in "$@"; do
  case $arg in
    *=*)
      params+=(-G "$arg")
      settings+=" $arg"
      name+="_${arg//=/}"
      ;;
    *) lists+=("$arg") ;;
  esac
done

period=$(awk '$1 == "set" && $2 == "clk_period" { print $3 }' syn/constraint.sdc)

# UNIT BOUNDARIES
# Every unit stays a module of its own, so the cells can be counted per unit.
# All logic below a unit is flattened into it. SYNTH_HIER=1 keeps every module.
units=${SYNTH_UNITS-slx_regs slx_ring slx_dma slx_stage slx_cpl slx_key slx_core \
  slx_red slx_ctl slx_cpa slx_chk slx_seq slx_dbg}
keep=""
for unit in $units; do
  [[ $unit == "$top" ]] || keep+=" $unit\$*"
done
flatten=-flatten
if [[ ${SYNTH_HIER:-0} == 1 ]]; then
  flatten=""
  keep=""
  name+=_hier
fi
keep_cmd=""
[[ -z $keep ]] || keep_cmd="setattr -mod -set keep_hierarchy 1$keep"

# UNITS TIMED ALONE
# Ports that a flop drives in the full design, and modules left as black boxes
# so that the wide state of slx_red maps in reasonable time.
flop_inputs=${SYNTH_FLOP_INPUTS-}
boxes=${SYNTH_BLACKBOX-}
case $top in
  slx_ctl)
    flop_inputs=${SYNTH_FLOP_INPUTS-"a_sum_low_i* a_carry_low_i* b_sum_low_i* b_carry_low_i*
      u_sum_low_i* u_carry_low_i* y_sum_low_i* y_carry_low_i* a0_low_i* b0_low_i* zero_a_i zero_b_i"}
    ;;
  slx_core)
    flop_inputs=${SYNTH_FLOP_INPUTS-"word_valid_i"}
    ;;
  slx_red)
    flop_inputs=${SYNTH_FLOP_INPUTS-"sel_a_i* sel_b_i* sel_u_i* sel_y_i*"}
    ;;
  slx_red_bezout)
    flop_inputs=${SYNTH_FLOP_INPUTS-"sel_i* partner_sum_i* partner_carry_i* mul1_i* mul3_i*
      shared_sum_i* shared_carry_i* shared_drop_i*"}
    ;;
esac
flop_inputs=$(tr -s " \n" " " <<<"$flop_inputs" | sed "s/^ //; s/ $//")
box_cmd=""
for module in $boxes; do
  box_cmd+=" $module\$*"
  name+="_no_$module"
done
[[ -z $box_cmd ]] || box_cmd="blackbox$box_cmd"

# A lighter abc script for the wide datapath, where the stock one takes hours.
abc_script=$FLOW_HOME/scripts/abc_speed.script
if [[ ${SYNTH_ABC:-speed} == fast ]]; then
  abc_script=syn/abc_fast.script
  name+=_fast
fi
out=${SYNTH_OUT:-build/synth/$name}
platform=$FLOW_HOME/platforms/asap7
export YOSYS_MAX_THREADS=${YOSYS_MAX_THREADS:-4}
mkdir -p "$out" build/synth/lib

# FILE LISTS
expand() {
  local line
  while read -r line; do
    case $line in
      -f*) expand <"${line#-f }" ;;
      +incdir+*) echo "-I ${line#+incdir+}" ;;
      "") ;;
      *) echo "$line" ;;
    esac
  done
}
sources=$(cat "${lists[@]}" | expand | awk '!seen[$0]++' | tr '\n' ' ')

# SLOW-CORNER LIBRARIES
# RVT at SS, as the flow's WC corner. Yosys and OpenSTA read them unpacked.
libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  lib=build/synth/lib/asap7sc7p5t_$group.lib
  [[ -s $lib ]] || zcat -f "$platform"/lib/NLDM/asap7sc7p5t_"$group".lib* >"$lib"
  libs+=("$lib")
done
seq_lib=${libs[4]}
lib_args=$(printf -- '-liberty %s ' "${libs[@]}")
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"

# SYNTHESIS
# Generic abc is skipped, because it turns the adders into ripple chains.
cat >"$out/synth.ys" <<EOF
read_liberty -lib ${libs[*]}
read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --keep-hierarchy --top $top ${params[*]} $sources
hierarchy -check -top $top
$box_cmd
$keep_cmd
synth -top $top $flatten -noabc -extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v
opt -purge
rename -wire
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $seq_lib $dont_use
opt
setundef -zero
abc -D $period -script $abc_script -constr $out/abc.constr $lib_args $dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $out/stat.txt stat $lib_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
EOF
yosys -q -l "$out/yosys.log" -s "$out/synth.ys"

# TIMING
# Before placement the clock is ideal and nets carry no wire load. Recovery
# checks are off, because the reset tree is not buffered yet. A flop-driven
# port gets the clock-to-output delay of a reset flop instead of 30% of the
# period.
flop_delay=100
cat >"$out/sta.tcl" <<EOF
foreach lib {${libs[*]}} { read_liberty \$lib }
read_verilog $out/netlist.v
link_design $top
read_sdc syn/constraint.sdc
set sta_recovery_removal_checks_enabled 0
foreach port {$flop_inputs} {
  set_input_delay $flop_delay -clock clk [get_ports \$port]
  set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN [get_ports \$port]
}
report_checks -path_delay max -fields {fanout slew cap} -digits 1 >$out/worst_path.txt
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \\
  -format summary -digits 1 >$out/endpoints.txt
report_worst_slack -max -digits 1 >$out/timing.txt
report_tns -max -digits 1 >>$out/timing.txt
set report [open $out/timing.txt a]
puts \$report "failing endpoints [sta::endpoint_violation_count max]"
close \$report
EOF
sta -no_splash -exit "$out/sta.tcl" >"$out/sta.log" 2>&1

# REPORT
{
  echo "design $top$settings"
  echo "clock ${period} ps, ASAP7 RVT SS NLDM, ideal clock, no wire load"
  awk '/^=== / { cells = 0; flops = 0 } $NF == "cells" { cells = $1 } $NF ~ /^(DFF|DHL|DLL)/ { flops += $1 }
       /Chip area/ { area = $NF } END { print "cells", cells; print "flops", flops; print "area", area, "um2" }' \
    "$out/stat.txt"
  [[ -z $flop_inputs ]] || echo "inputs driven by a flop: $flop_inputs"
  [[ -z $boxes ]] || echo "black boxes: $boxes"
  cat "$out/timing.txt"
  awk '/^Startpoint/ { print "worst_start", $2 } /^Endpoint/ { print "worst_end", $2 }
       /data arrival time/ { print "worst_arrival", $1; exit }' "$out/worst_path.txt"
  echo
  echo "worst paths by register group (slack, endpoints, start, end)"
  awk 'function group(pin) { sub(/\/[A-Z]+$/, "", pin); sub(/\$_.*$/, "", pin); gsub(/\[[0-9]+\]/, "[*]", pin); return pin }
       $NF ~ /^-?[0-9.]+$/ && NF >= 5 {
         key = group($1) " -> " group($3)
         if (!(key in worst)) { worst[key] = $NF; order[++n] = key }
         count[key]++
       }
       END { for (i = 1; i <= n; i++) printf "%8.1f %6d  %s\n", worst[order[i]], count[order[i]], order[i] }' \
    "$out/endpoints.txt" >"$out/groups.txt"
  head -n 20 "$out/groups.txt"
  echo
  echo "cells and flops per unit, each with the logic flattened into it"
  awk '/^=== design hierarchy/ { exit }
       /^=== / { module = $2; sub(/\$.*/, "", module); next }
       module == "" { next }
       $NF == "cells" {
         if (!(module in cells)) order[++n] = module
         cells[module] += $1
       }
       $NF ~ /^(DFF|DHL|DLL)/ { flops[module] += $1 }
       END { for (i = 1; i <= n; i++) printf "%10d %8d  %s\n", cells[order[i]], flops[order[i]], order[i] }' \
    "$out/stat.txt"
} >"$out/report.txt"
cat "$out/report.txt"

# VERDICT
# A worst slack of INF means that no path was timed.
awk '/^worst slack max / { slack = $4 } /^failing endpoints / { failing = $3 }
     END { exit !(slack ~ /^-?[0-9]+(\.[0-9]+)?$/ && failing == "0") }' "$out/timing.txt"
