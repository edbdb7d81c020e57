#!/bin/bash
# Runs a coverage build with a data file of its own in LBG_COV_DIR, so runs in parallel never
# share one, or with build/<testbench>/coverage.dat when LBG_COV_DIR is not set
if [ -n "${LBG_COV_DIR:-}" ]; then
  mkdir -p "$LBG_COV_DIR"
  data="$LBG_COV_DIR/$(basename "$(dirname "$0")")_$$_$(date +%s%N).dat"
else
  data="$(dirname "$0")/coverage.dat"
fi
exec "$0.real" "$@" "+verilator+coverage+file+$data"
