#!/usr/bin/env bash
# Usage: top_tests.sh [NUM_CORES | CONFIG...]
# With no argument every build of dv/top/configs.list runs. NUM_CORES runs
# dv/top/tests.list alone with that many cores and eight contexts. A check is
# named top_TEST_cCORES_wW, with _xN added when the build has N contexts
# other than eight. TOP_SEED picks the seed of the random initial state
# (default 1), and a run with another seed adds _sSEED to the check name.
set -uo pipefail
jobs=${JOBS:-$(nproc)}
tests=dv/top/tests.list
configs=dv/top/configs.list
time_limit=${TOP_TIME_LIMIT:-1200}
export TOP_SEED=${TOP_SEED:-1}
TOP_SUFFIX=
[ "$TOP_SEED" = 1 ] || TOP_SUFFIX=_s$TOP_SEED
export TOP_SUFFIX

config_name() {
  local w=$1 cores=$2 contexts=$3
  if [ "$contexts" -eq 8 ]; then echo "c${cores}_w$w"; else echo "c${cores}_w${w}_x$contexts"; fi
}

# BUILDS: W, cores, contexts and test words
mkdir -p build/top
if [[ ${1:-} =~ ^[0-9]+$ ]]; then
  awk '!/^#/ && NF {sub("W=", "", $2); print $2}' "$tests" | sort -un |
    while read -r w; do echo "$w $1 8 list"; done >build/top/configs.txt
else
  grep -v '^#' "$configs" | awk 'NF' | while read -r w cores contexts words; do
    name=$(config_name "$w" "$cores" "$contexts")
    if [ $# -eq 0 ] || [[ " $* " == *" $name "* ]]; then echo "$w $cores $contexts $words"; fi
  done >build/top/configs.txt
fi
if [ ! -s build/top/configs.txt ]; then
  echo "FAIL top_configs" >>build/results.txt
  echo "no top-level build selected by: $*"
  exit 0
fi

# RUNS: config, W, cores, contexts, test, job limit
while read -r w cores contexts words; do
  name=$(config_name "$w" "$cores" "$contexts")
  for word in $words; do
    if [ "$word" = list ]; then
      awk -v w="$w" -v cores="$cores" '!/^#/ && NF && $2 == "W=" w {
          least = 1
          for (i = 3; i <= NF; i++) if ($i ~ /^min_cores=/) { sub("min_cores=", "", $i); least = $i }
          if (cores >= least) print $1 }' "$tests" |
        while read -r test; do echo "$name $w $cores $contexts $test 0"; done
    else
      limit=0
      [[ $word == *:* ]] && limit=${word#*:}
      echo "$name $w $cores $contexts ${word%%:*} $limit"
    fi
  done
done <build/top/configs.txt | sort -k2,2nr -s >build/top/runs.txt

# With COVERAGE=1 every run writes build/coverage/dat/CHECK.dat.
coverage=
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage="--coverage-line --coverage-user dv/coverage/coverage.vlt"
  mkdir -p build/coverage/dat
  awk -v suffix="$TOP_SUFFIX" '{print "top_" $5 "_" $1 suffix}' build/top/runs.txt >>build/coverage/expected.txt
fi
export coverage

# The wide datapath puts a 2,052-bit '0 replication past the default limit.
# Constructors and initial blocks run once, so they are compiled without
# optimization to shorten the wide builds. At W = 64 nothing is optimized,
# which takes a third off the build (mutant runs repeat it) while every test
# still runs in seconds. The testbench forces the reset synchronizer at time
# zero, which Verilator reports as a second driver of that flop.
# The mutant rows rebuild the one-core W = 64 testbench, so its C++ goes into
# eight compile groups instead of one. A mutant then recompiles about an
# eighth of the code, while the full build takes about 40% longer.
build_one() {
  local w=$1 cores=$2 contexts=$3 threads=$4
  local name fast=-O1 groups=()
  name=$(config_name "$w" "$cores" "$contexts")
  [ "$w" -le 64 ] && fast=-O0
  [ "$name" = c1_w64 ] && groups=(--output-groups 8)
  mkdir -p "build/top/$name"
  # shellcheck disable=SC2086
  scripts/run_check.sh "build_top_$name$TOP_SUFFIX" verilator $coverage --binary --timing --assert \
    -x-assign unique -x-initial unique -Wno-WIDTH -Wno-MULTIDRIVEN --replication-limit 16384 -O2 \
    -MAKEFLAGS "OPT_FAST=$fast OPT_SLOW=-O0 OPT_GLOBAL=$fast" --output-split-cfuncs 2000 "${groups[@]}" \
    --top-module tb_slx_top -GW="$w" -GNUM_CORES="$cores" -GNUM_CTX="$contexts" \
    -Mdir "build/top/$name" -f rtl/top.f -f dv/top/tb.f -o sim -j "$threads"
}
export -f build_one config_name

# Two builds at a time overlap the single-threaded front end of one with the
# C++ compile of the other.
slots=$((jobs >= 2 ? 2 : 1))
threads=$(((jobs + slots - 1) / slots))
awk '{print $1, $2, $3}' build/top/configs.txt | sort -k1,1nr |
  xargs -P "$slots" -L 1 bash -c 'build_one "$0" "$1" "$2" '"$threads"

# One run keeps an evenly spaced subset of the vectors when a limit is given.
# A test with a job file in dv/tests/cases takes its jobs from there.
run_one() {
  local name=$1 w=$2 test=$3 limit=$4
  local dir=build/top/$name
  local cases=dv/tests/cases/top_$test.txt
  local log=$dir/$test.log
  [ "$TOP_SEED" = 1 ] || log=$dir/$test$TOP_SUFFIX.log
  local source=()
  [ -f "$cases" ] && source=(--jobs "$cases")
  [ -x "$dir/sim" ] || { echo "no simulator in $dir"; return 1; }
  python3 dv/top/top_vectors.py --test "$test" --width "$w" --seed 1 "${source[@]}" --out "$dir/$test.all" ||
    return 1
  if [ "$limit" -gt 0 ]; then
    total=$(grep -vc '^#' "$dir/$test.all")
    awk -v keep="$limit" -v total="$total" '/^#/ {print; next}
      { if (k < keep && n == int(k * total / keep)) { print; k++ } n++ }' "$dir/$test.all" >"$dir/$test.vec"
  else
    cp "$dir/$test.all" "$dir/$test.vec"
  fi
  local dat=()
  [ -n "$coverage" ] && dat=("+verilator+coverage+file+build/coverage/dat/top_${test}_$name$TOP_SUFFIX.dat")
  # A failed assertion does not stop the run, so that the test still ends and
  # writes its coverage data. The check fails on the error line instead.
  timeout "$TOP_TIME_LIMIT" "$dir/sim" +TEST="$test" +VECTORS="$dir/$test.vec" +SEED=1 +verilator+seed+"$TOP_SEED" \
    +verilator+rand+reset+2 +verilator+error+limit+1000 "${dat[@]}" >"$log" 2>&1
  grep -q "^TEST $test PASS" "$log" && ! grep -q "%Error" "$log"
}
export -f run_one
export TOP_TIME_LIMIT=$time_limit

# Runs go widest first, so the long ones do not trail at the end.
xargs -P "$jobs" -L 1 bash -c \
  'scripts/run_check.sh "top_${4}_$0$TOP_SUFFIX" bash -c "run_one $0 $1 $4 $5"' <build/top/runs.txt
exit 0
