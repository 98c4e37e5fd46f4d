#!/usr/bin/env bash
# Synthesis of the whole block, timed at the slow corner
set -euo pipefail

cd "$(dirname "$0")/.."
root=$(pwd)
unit=${SYNTH_UNIT:-oyx_top}

# Pick the build, each in its own work folder
if [ "${RX16:-0}" = 1 ]; then
  folder=build/syn_rx16
  build="16-antenna build"
else
  folder=build/syn
  build="8-antenna build"
fi
work=$root/$folder
log=$work/synth_$unit.log

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FAIL, FLOW_HOME does not point to the OpenROAD flow scripts"
  exit 1
fi
mkdir -p "$work"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES=3 TMPDIR=/tmp
  OYX_UNIT="$unit" OYX_RX16="${RX16:-0}")

# Start from scratch, because a file dropped from the list leaves no newer file
echo "synth: $unit of the $build on ASAP7 at 2604 ps, log in $folder/synth_$unit.log"
"${flow[@]}" clean_synth >"$log" 2>&1
if ! /usr/bin/time -f "peak memory %M kB, %e s" "${flow[@]}" synth >>"$log" 2>&1; then
  tail -20 "$log"
  echo "synth: FAIL, see $folder/synth_$unit.log"
  exit 1
fi
echo "synth: $unit synthesized, $(tail -1 "$log")"

# Count and time the netlist
echo "synth: timing $unit at WC"
"${flow[@]}" run RUN_SCRIPT="$root/syn/synth_report.tcl" RUN_LOG_NAME_STEM=synth_report 2>&1 |
  grep '^synth: '
