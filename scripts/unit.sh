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

# Every testbench may import the shared package, which a caller can also name.
common=dv/unit/common/tb_util_pkg.sv
[[ " $* " == *" $common "* ]] && common=

# With COVERAGE=1 the run writes build/coverage/dat/unit_NAME.dat.
coverage=()
run_coverage=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user dv/coverage/coverage.vlt)
  run_coverage=(+verilator+coverage+file+build/coverage/dat/unit_$name.dat)
  mkdir -p build/coverage/dat
  echo "unit_$name" >>build/coverage/expected.txt
fi

verilator --binary --timing --assert -j "$(nproc)" -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
  -f rtl/top.f -Idv/unit/$name --top-module "$top" -Mdir "$dir" "${coverage[@]}" $common "$@" $files >/dev/null
"$dir/V$top" +verilator+rand+reset+2 +verilator+seed+7 "${run_coverage[@]}"
