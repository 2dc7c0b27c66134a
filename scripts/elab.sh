#!/usr/bin/env bash
# Reads the design with Yosys and fails on a latch, a combinational loop,
# an undriven or a multiply driven net.
# Usage: elab.sh TOP FILELIST[,FILELIST...] [PARAM=VALUE ...]
set -euo pipefail
top=$1
list=$2
shift 2
params=""
for p in "$@"; do params="$params -G $p"; done

# file lists nest with -f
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
args=$(for one in ${list//,/ }; do expand <"$one"; done | awk '!seen[$0]++' | tr '\n' ' ')
mkdir -p build/logs
yosys -q -l "build/logs/elab_${top}_yosys.log" -p "
  read_slang -D SYNTHESIS --top $top $params $args
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
"
