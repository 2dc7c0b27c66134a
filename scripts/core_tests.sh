#!/usr/bin/env bash
# Builds the core testbench at each width and runs the model's vector sets,
# recording each run as core_SET_MODE.
# Usage: core_tests.sh [WIDTH ... | core_SET_MODE]
# A check name builds its width alone and runs only that run.
set -uo pipefail
only=
if [[ ${1:-} == core_* ]]; then
  only=${1#core_}
  widths=$(echo "$only" | sed -n 's/^.*_W\([0-9]*\)_.*$/\1/p')
else
  widths=${*:-8 16 64 256 1024}
fi
jobs=${JOBS:-$(nproc)}
export vec=build/coretb/vec
mkdir -p "$vec"
subset=()
[ -n "$only" ] && subset=(--widths "$widths" --sets "${only%%_*}")
scripts/run_check.sh core_vectors python3 dv/model/gen_vectors.py "$vec" --seed 1 --count 200 "${subset[@]}"

# With COVERAGE=1 every run writes build/coverage/dat/CHECK.dat.
coverage=
cover_files=
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage="--coverage-line --coverage-user dv/coverage/coverage.vlt"
  cover_files="dv/core/slx_core_cover.sv dv/unit/red_loop/slx_ctl_cover.sv"
  mkdir -p build/coverage/dat
fi
export coverage cover_files

build() {
  # shellcheck disable=SC2086
  verilator $coverage --binary --timing --assert -x-assign unique -x-initial unique -Wall -Wno-UNUSED \
    -O2 -CFLAGS -O1 -f rtl/common.f -f rtl/core.f dv/core/tb_slx_core.sv $cover_files \
    --top-module tb_slx_core -GW="$1" -GNUM_CTX=8 -Mdir "build/coretb/w$1" -o tb -j 2
}
export -f build
# Widest first, so the longest builds and runs do not trail at the end.
widths=$(printf '%s\n' $widths | sort -rn | tr '\n' ' ')
printf '%s\n' $widths | xargs -P "$jobs" -I{} scripts/run_check.sh core_build_w{} bash -c 'build {}'

# one run: width, set, label, plusargs
run() {
  local w=$1 set=$2 label=$3
  shift 3
  local log=build/coretb/${set}_$label.log
  [ -n "$coverage" ] && set -- "$@" "+verilator+coverage+file+build/coverage/dat/core_${set}_$label.dat"
  "build/coretb/w$w/tb" +verilator+rand+reset+2 +VEC="$vec/$set.txt" +SEED=1 "$@" >"$log" 2>&1 &&
    grep -Eq '^[0-9]+ passed, 0 failed' "$log"
}
export -f run

{
  for w in $widths; do
    case $w in
      8)
        for shard in 0 1 2 3 4 5 6 7; do
          echo "8 exhaustive_W8 plain_s$shard +SHARDS=8 +SHARD=$shard"
          echo "8 exhaustive_W8 ct_s$shard +CT=1 +SHARDS=8 +SHARD=$shard"
        done
        echo "8 exhaustive_W8 abort +ABORT=1 +MAX=20000"
        echo "8 exhaustive_W8 halt +HALT=16 +SHARDS=16 +SHARD=3 +WDOG=200000"
        echo "8 exhaustive_W8 secret_ct +SECRET=1 +CT=1 +MAX=4000"
        sets="corners_W8"
        ;;
      1024)
        echo "1024 corners_W1024 plain +MINW=257"
        echo "1024 random_W1024 ct +CT=1 +MAX=20"
        echo "1024 random_W1024 secret_ct +SECRET=1 +CT=1 +MAX=20"
        sets=""
        ;;
      *) sets="random_W$w corners_W$w" ;;
    esac
    for set in $sets; do
      echo "$w $set plain"
      echo "$w $set ct +CT=1"
      echo "$w $set abort +ABORT=1"
      echo "$w $set resets +RESETS=4 +MAX=2000"
      echo "$w $set rerun +UPSET=1 +MAX=200"
      echo "$w $set fault +UPSET=2 +MAX=200"
      echo "$w $set halt +HALT=40 +ABORT=1 +MAX=100 +WDOG=400000 +TRACE=$vec/${set}_trace.txt"
      echo "$w $set port_rerun +UPSET=1 +UPSET_PORT=1 +MAX=100"
      echo "$w $set port_fault +UPSET=2 +UPSET_PORT=1 +MAX=100"
      echo "$w $set secret_ct +SECRET=1 +CT=1"
      echo "$w $set secret_abort +SECRET=1 +ABORT=1 +MAX=200"
      echo "$w $set secret_rerun +SECRET=1 +UPSET=1 +MAX=50"
      echo "$w $set secret_fault +SECRET=1 +UPSET=2 +MAX=50"
    done
  done
} >build/coretb/runs.txt
[ -n "$coverage" ] && awk '{print "core_" $2 "_" $3}' build/coretb/runs.txt >>build/coverage/expected.txt

if [ -n "$only" ]; then
  awk -v only="$only" '$2 "_" $3 == only' build/coretb/runs.txt >build/coretb/runs.one
  mv build/coretb/runs.one build/coretb/runs.txt
  if [ ! -s build/coretb/runs.txt ]; then
    echo "FAIL core_$only" >>build/results.txt
    echo "no core run named core_$only"
    exit 0
  fi
fi

# model traces for the halt runs, which read the first 100 jobs of a set
awk '$3 == "halt" && $2 !~ /exhaustive/ {print $1, $2}' build/coretb/runs.txt | sort -u |
  while read -r w set; do
    scripts/run_check.sh core_trace_$set python3 dv/model/gen_trace.py "$vec/$set.txt" \
      "$vec/${set}_trace.txt" --width "$w" --max 100
  done
xargs -P "$jobs" -L 1 bash -c 'scripts/run_check.sh core_${1}_$2 bash -c "run $0 $1 $2 ${*:3}"' \
  <build/coretb/runs.txt

# The constant-time count must agree across the shards of one set: one
# count per opcode.
if [ -z "$only" ] && [[ " $widths " == *" 8 "* ]]; then
  pairs=$(cat build/coretb/exhaustive_W8_ct_s*.log 2>/dev/null |
    sed -n 's/^ct \([A-Z]*\) w=\([0-9]*\): [0-9]* jobs, \([0-9]*\) cycles.*/\1 \2 \3/p' | sort -u)
  ops=$(echo "$pairs" | awk 'NF {print $1}' | sort -u | wc -l)
  rows=$(echo "$pairs" | awk 'NF' | wc -l)
  if [ "$ops" -eq 2 ] && [ "$rows" -eq 2 ]; then
    echo "PASS core_ct_shards_agree" >>build/results.txt
  else
    echo "FAIL core_ct_shards_agree" >>build/results.txt
  fi
fi
exit 0
