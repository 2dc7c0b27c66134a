#!/usr/bin/env bash
# Usage: faults.sh [--dir FOLDER] [W] [UNIFORM_POINTS] [POINTS_PER_NAMED_REGISTER] [SEED]
# A missed target or a campaign that cannot run fails.
set -euo pipefail
root=build/faults
if [ "${1:-}" = --dir ]; then
  root=$2
  shift 2
fi
width=${1:-64}
count=${2:-1000}
named=${3:-25}
seed=${4:-1}
jobs=${JOBS:-$(nproc)}
dir=$root/W$width
points=$dir/seed$seed

# Assertions are left out because an upset would trip them, and the campaign
# measures what the hardware itself reports. MULTIDRIVEN is waived because
# the testbench writes core flops by hierarchical reference. The token check
# of slx_cpl is built with the core, because it decides how a result ends.
mkdir -p "$dir"
binary=$dir/obj/Vtb_slx_faults
sources=$(grep -hv '^+incdir' rtl/common.f rtl/core.f | tr '\n' ' ')
token_check=rtl/top/slx_cpl_token.sv
if [ ! -x "$binary" ] || [ -n "$(find $sources $token_check rtl/common dv/faults/*.sv dv/faults/*.svh -newer "$binary" | head -n 1)" ]; then
  verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
    +define+SLX_NO_ASSERT --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
    --build-jobs "$jobs" -f rtl/common.f -f rtl/core.f -Idv/faults -GW="$width" \
    --top-module tb_slx_faults -Mdir "$dir/obj" $token_check dv/faults/tb_slx_faults.sv >"$dir/build.log" 2>&1 ||
    { tail -n 20 "$dir/build.log"; exit 1; }
fi

# The register table must hold every flop of the core, as Yosys counts them.
# opt_clean runs before the count because proc also gives a flop to every
# variable declared inside an always_ff block (the word temporaries of
# slx_dbg). They are written before they are read, so those flops have no
# load and never reach a netlist.
yosys -q -p "read_slang -D SYNTHESIS --top slx_core -G W=$width -I rtl/common $sources
  hierarchy -top slx_core; proc; flatten; opt_clean; memory_collect; memory_map
  tee -q -o $dir/flops.txt stat -width" >"$dir/yosys.log" 2>&1 ||
  { tail -n 20 "$dir/yosys.log"; exit 1; }
flops=$(awk '$2 ~ /dff/ { n = $2; sub(/.*_/, "", n); total += $1 * n } END { print total + 0 }' \
  "$dir/flops.txt")
table=$("$binary" +TABLE | awk '$1 == "TABLE" { print $6 }')
echo "core flops: $flops counted by Yosys, $table in the upset table"
if [ "$flops" != "$table" ]; then
  echo "the upset table in dv/faults does not cover every core flop"
  exit 1
fi

rm -rf "$points"
python3 dv/faults/faults.py draw --width "$width" --count "$count" --named "$named" \
  --seed "$seed" --shards "$jobs" --out "$points"

pids=()
for ((shard = 0; shard < jobs; shard++)); do
  "$binary" +POINTS="$points/points_$shard.txt" +SEED=$((seed * 1000 + shard)) \
    >"$points/log_$shard.txt" 2>&1 &
  pids+=($!)
done
status=0
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
if [ "$status" -ne 0 ]; then
  echo "a shard failed, see $points/log_*.txt"
  grep -h "Fatal\|Error" "$points"/log_*.txt | head -n 5
  exit 1
fi

python3 dv/faults/faults.py report --width "$width" --count "$count" --named "$named" \
  --seed "$seed" --out "$points" | tee "$dir/report_seed$seed.txt"
exit "${PIPESTATUS[0]}"
