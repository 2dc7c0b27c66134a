#!/usr/bin/env bash
# Builds and runs one unit testbench in dv/unit/NAME with Verilator.
# Usage: unit.sh NAME [extra verilator arguments]
set -euo pipefail
name=$1
shift
dir=build/unit_$name
mkdir -p "$dir"
files=$(ls dv/unit/$name/*.sv)
top=$(basename "$(ls dv/unit/$name/tb_*.sv | head -n 1)" .sv)
verilator --binary --timing --assert -j "$(nproc)" -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
  -f rtl/top.f -Idv/unit/$name --top-module "$top" -Mdir "$dir" "$@" $files >/dev/null
"$dir/V$top" +verilator+rand+reset+2 +verilator+seed+7
