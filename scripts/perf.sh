#!/usr/bin/env bash
# Measures the performance targets and prints each figure beside its target.
# Usage: perf.sh [--dir FOLDER] [fast] [ct] [load]   (all three when none is given)
# A missed target or a figure that cannot be measured fails the run.
set -uo pipefail
cd "$(dirname "$0")/.."
out=build/perf
if [ "${1:-}" = --dir ]; then
  out=$2
  shift 2
fi
shards=${JOBS:-$(nproc)}
status=0
mkdir -p "$out"
export TMPDIR=${TMPDIR:-/tmp}

# The per-cycle code is compiled with -O1 and the rest without optimization,
# which halves the W = 1,024 builds against -O2 and slows the runs by less
# than a tenth.
cflags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

build_core() {
  local w=$1
  verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -O2 \
    -MAKEFLAGS "$cflags" -f rtl/common.f -f rtl/core.f dv/core/tb_slx_core.sv dv/perf/slx_core_probe.sv \
    --top-module tb_slx_core -GW="$w" -Mdir "$out/core_w$w" -o sim -j "$shards" \
    >"$out/build_core_w$w.log" 2>&1 && return 0
  echo "NOT MEASURED: core harness W=$w does not build (log: $out/build_core_w$w.log)"
  return 1
}

# Runs one part's set in shards of contiguous seeds, one process each. The
# harness streams operands with a fixed latency of 4 cycles (the stage's
# maximum) and never holds back a result slot.
run_shards() {
  local name=$1 part=$2 w=$3 total=$4
  local per=$(((total + shards - 1) / shards))
  local first count tag
  for ((first = 0; first < total; first += per)); do
    count=$((first + per > total ? total - first : per))
    tag=$out/${name}_$(printf %03d "$first")
    (python3 scripts/perf.py vectors "$part" --width "$w" --first "$first" --count "$count" \
      --out "$tag.vec" && "$out/core_w$w/sim" +VEC="$tag.vec" +BP=0 +LAT=4 +SHOW=5 +SEED=1 \
      +verilator+rand+reset+2 +verilator+seed+1 >"$tag.log" 2>&1) &
  done
  wait
}

part_fast() {
  echo "== fast mode, core harness W=1024"
  rm -f "$out"/fast_*
  build_core 1024 || return 1
  run_shards fast fast 1024 1000
  python3 scripts/perf.py summary fast "$out"
}

part_ct() {
  echo "== constant-time mode, core harness W=8 (exhaustive), 256 and 1024 (seeded)"
  rm -f "$out"/ct_w*
  local pids=() failed=0 pid w
  for w in 8 256 1024; do
    build_core "$w" &
    pids+=($!)
  done
  for pid in "${pids[@]}"; do wait "$pid" || failed=1; done
  [ $failed -eq 0 ] || return 1
  run_shards ct_w8 ct 8 256
  run_shards ct_w256 ct 256 256
  run_shards ct_w1024 ct 1024 96
  python3 scripts/perf.py summary ct "$out"
}

part_load() {
  local dir=$out/top_w1024_c2
  echo "== sustained load, top level W=1024 with two cores"
  rm -f "$out"/sustained.*
  if ! verilator --binary --timing --assert -x-assign unique -x-initial unique -Wno-WIDTH -Wno-MULTIDRIVEN -O2 \
    -MAKEFLAGS "$cflags" --output-split-cfuncs 2000 --top-module tb_slx_top -GW=1024 -GNUM_CORES=2 \
    -Mdir "$dir" -f rtl/top.f -f dv/top/tb.f -o sim -j "$shards" >"$out/build_top_w1024_c2.log" 2>&1; then
    echo "NOT MEASURED: top level W=1024 does not build (log: $out/build_top_w1024_c2.log)"
    return 1
  fi
  python3 scripts/perf.py load-jobs --width 1024 --out "$out/sustained.jobs" &&
    python3 dv/top/top_vectors.py --test sustained --width 1024 --seed 1 \
      --jobs "$out/sustained.jobs" --out "$out/sustained.vec" &&
    "$dir/sim" +TEST=sustained +VECTORS="$out/sustained.vec" +SEED=1 +verilator+seed+1 \
      +verilator+rand+reset+2 >"$out/sustained.log" 2>&1
  python3 scripts/perf.py summary load "$out"
}

parts=("$@")
[ ${#parts[@]} -eq 0 ] && parts=(fast ct load)
for part in "${parts[@]}"; do
  case $part in
    fast | ct | load) "part_$part" || status=1 ;;
    *)
      echo "unknown part $part (fast, ct or load)"
      status=1
      ;;
  esac
done
exit $status
