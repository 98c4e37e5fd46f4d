#!/usr/bin/env bash
# Layout of the units one after the other
set -euo pipefail

cd "$(dirname "$0")/.."
root=$(pwd)

# Pick the build, each in its own work folder
if [ "${RX16:-0}" = 1 ]; then
  folder=build/pnr_rx16
else
  folder=build/pnr
fi
work=$root/$folder
max_cells=${PNR_MAX_CELLS:-40000}
# oyx_qrd, oyx_eq and oyx_wht are laid out in the parts of syn/config.mk
units=${PNR_UNITS:-"oyx_regs oyx_job oyx_dma oyx_aug oyx_rsqrt oyx_qrd_rest oyx_qrd_lane oyx_filt
  oyx_fbuf oyx_eq_rest oyx_eq_mac_rest oyx_eq_mul_lo oyx_eq_mul_hi oyx_demap oyx_pack
  oyx_wht_rest oyx_wht_stage oyx_wht_factor_rest oyx_wht_factor_seq oyx_wht_mac_rest
  oyx_wht_mul_lo oyx_wht_mul_hi"}

# Print the table of routed units from their reports, and fail on a unit
# without one
table() {
  local unit log line missing=0
  printf '%-19s %7s %6s %6s %8s %6s %8s %5s %9s %9s %9s %9s %s\n' unit cells ports macros \
    area_um2 util unrouted drc setup_wc hold_wc setup_bc hold_bc result
  for unit in $units; do
    log=$work/logs/asap7/$unit/base/pnr_report.log
    line=$(grep -h '^pnr: summary ' "$log" 2>/dev/null | tail -1 || true)
    if [ -z "$line" ]; then
      printf '%-19s %s\n' "$unit" "no report"
      missing=1
      continue
    fi
    set -- $line
    shift 2
    printf '%-19s %7s %6s %6s %8s %5s%% %8s %5s %9s %9s %9s %9s %s\n' "$@"
    [ "${13}" = PASS ] || missing=1
  done
  return $missing
}

if [ "${1:-}" = table ]; then
  echo "pnr: results in $folder"
  if table; then
    echo "pnr: PASS, every unit routed and timed"
    exit 0
  fi
  echo "pnr: FAIL, a unit is missing or failed"
  exit 1
fi

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FAIL, FLOW_HOME does not point to the OpenROAD flow scripts"
  exit 1
fi
mkdir -p "$work"

# Run one flow at a time, because a routed unit can take most of the memory
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="${PNR_CORES:-2}" TMPDIR=/tmp OYX_LAYOUT=1 \
  OYX_RX16="${RX16:-0}")
timed=(/usr/bin/time -f "peak memory %M kB, %e s")

failed=""
for unit in $units; do
  log=$work/pnr_$unit.log
  : >"$log"
  rm -f "$work/logs/asap7/$unit/base/pnr_report.log"
  echo "pnr: $unit, log in $folder/pnr_$unit.log"

  # Synthesize and check the size
  echo "pnr: $unit synth"
  if ! "${timed[@]}" "${flow[@]}" OYX_UNIT="$unit" synth >>"$log" 2>&1; then
    tail -20 "$log"
    failed="$failed $unit"
    continue
  fi
  cells=$(awk '$NF == "cells" { print $1; exit }' \
    "$work/reports/asap7/$unit/base/synth_stat.txt" 2>/dev/null || true)
  if [ -z "$cells" ]; then
    echo "pnr: $unit has no cell count in synth_stat.txt"
    failed="$failed $unit"
    continue
  fi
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

table || true
if [ -n "$failed" ]; then
  echo "pnr: FAIL:$failed"
  exit 1
fi
echo "pnr: PASS, $units"
