#!/usr/bin/env bash
# Builds the top-level testbench once per width and runs dv/top/tests.list,
# recording each test as top_NAME_wW.
# Usage: top_tests.sh [NUM_CORES]
set -uo pipefail
cores=${1:-1}
jobs=$(nproc)
widths=$(awk '{print $2}' dv/top/tests.list | sort -u | sed 's/W=//')
for w in $widths; do
  dir=build/top/c${cores}_w$w
  mkdir -p "$dir"
  scripts/run_check.sh build_top_c${cores}_w$w verilator --binary --timing --assert \
    -x-assign unique -x-initial unique -Wno-WIDTH -O2 -CFLAGS -O1 --top-module tb_slx_top \
    -GW="$w" -GNUM_CORES="$cores" -Mdir "$dir" -f rtl/top.f -f dv/top/tb.f -o sim -j "$jobs"
done

run_one() {
  local test=$1 w=$2 cores=$3
  local dir=build/top/c${cores}_w$w
  python3 dv/top/top_vectors.py --test "$test" --width "$w" --seed 1 --out "$dir/$test.vec" &&
    "$dir/sim" +TEST="$test" +VECTORS="$dir/$test.vec" +SEED=1 +verilator+seed+1 \
      +verilator+rand+reset+2 >"$dir/$test.log" 2>&1
  grep -q "^TEST $test PASS" "$dir/$test.log"
}
export -f run_one

while read -r test param; do
  [ -z "$test" ] && continue
  w=${param#W=}
  echo "$test $w"
done <dv/top/tests.list | xargs -P "$jobs" -n 2 bash -c \
  'scripts/run_check.sh top_${0}_c'"$cores"'_w$1 bash -c "run_one $0 $1 '"$cores"'"'
exit 0
