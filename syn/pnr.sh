#!/usr/bin/env bash
# Layout of the units one after the other
set -euo pipefail

cd "$(dirname "$0")/.."
root=$(pwd)
work=$root/build/syn
max_cells=${PNR_MAX_CELLS:-40000}
units=${PNR_UNITS:-"oyx_regs oyx_job oyx_dma oyx_aug oyx_rsqrt oyx_qrd oyx_filt oyx_fbuf oyx_eq oyx_demap oyx_pack"}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FAIL, FLOW_HOME does not point to the OpenROAD flow scripts"
  exit 1
fi
mkdir -p "$work"

# Run one flow at a time, because a routed unit can take most of the memory
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES=3 TMPDIR=/tmp)
timed=(/usr/bin/time -f "peak memory %M kB, %e s")

failed=""
for unit in $units; do
  log=$work/pnr_$unit.log
  : >"$log"
  echo "pnr: $unit, log in build/syn/pnr_$unit.log"

  # Synthesize and check the size
  echo "pnr: $unit synth"
  if ! "${timed[@]}" "${flow[@]}" OYX_UNIT="$unit" synth >>"$log" 2>&1; then
    tail -20 "$log"
    failed="$failed $unit"
    continue
  fi
  cells=$(awk '$NF == "cells" { print $1; exit }' \
    "$work/reports/asap7/$unit/base/synth_stat.txt")
  echo "pnr: $unit has $cells cells, $(tail -1 "$log")"
  if [ "$cells" -gt "$max_cells" ]; then
    echo "pnr: $unit is over $max_cells cells and is not laid out"
    failed="$failed $unit"
    continue
  fi

  # Lay out
  for step in floorplan place cts route finish; do
    echo "pnr: $unit $step"
    if ! "${timed[@]}" "${flow[@]}" OYX_UNIT="$unit" "$step" >>"$log" 2>&1; then
      tail -20 "$log"
      failed="$failed $unit"
      continue 2
    fi
    echo "pnr: $unit $step $(tail -1 "$log")"
  done

  # Check routing and timing at both corners
  if ! "${flow[@]}" OYX_UNIT="$unit" run RUN_SCRIPT="$root/syn/pnr_report.tcl" \
    RUN_LOG_NAME_STEM=pnr_report 2>&1 | grep '^pnr: '; then
    failed="$failed $unit"
  fi
done

if [ -n "$failed" ]; then
  echo "pnr: FAIL:$failed"
  exit 1
fi
echo "pnr: PASS, $units"
