#!/usr/bin/env bash
# Runs the OpenROAD flow on one unit, on a copy of rtl/ and syn/, then checks its reports.
# Usage: pnr.sh UNIT
set -euo pipefail
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
unit=$1
work=$PWD/build/pnr/$unit
rm -rf "$work"
mkdir -p "$work/src"
cp -r rtl syn "$work/src/"

make -C "$FLOW_HOME" DESIGN_CONFIG="$work/src/syn/config.mk" DESIGN="$unit" \
  SLX_ROOT="$work/src" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}" >"$work/flow.log" 2>&1 || {
  tail -n 20 "$work/flow.log"
  exit 1
}
python3 scripts/pnr_check.py "$work" "$unit"
