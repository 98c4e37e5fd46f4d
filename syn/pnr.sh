#!/usr/bin/env bash
# Layout of the units one after the other
set -euo pipefail

cd "$(dirname "$0")/.."
root=$(pwd)

# Pick the build, each in its own work folder. oyx_qrd, oyx_eq and oyx_wht,
# and oyx_filt of the 16-antenna build, are laid out in the parts of
# syn/config.mk.
if [ "${RX16:-0}" = 1 ]; then
  folder=build/pnr_rx16
  list="oyx_regs oyx_job oyx_dma oyx_aug oyx_rsqrt oyx_qrd_rest oyx_qrd_lane oyx_filt_rest
    oyx_filt_trees oyx_fbuf oyx_eq_ctl oyx_eq_coef oyx_eq_sample oyx_eq_mul_0 oyx_eq_mul_1
    oyx_eq_mul_2 oyx_eq_mul_3 oyx_demap oyx_pack"
  # A unit whose netlist is the same on both builds keeps the layout of the
  # 8-antenna build
  shared="oyx_rsqrt"

  # Parts of oyx_wht in the 16-antenna build. oyx_wht_rest and
  # oyx_wht_mac_rest are above the cell limit and fail its check.
  wht_parts="oyx_wht_rest oyx_wht_mac_rest oyx_wht_mul_0 oyx_wht_mul_1 oyx_wht_mul_2
    oyx_wht_mul_3 oyx_wht_mul_4 oyx_wht_mul_5 oyx_wht_mul_6 oyx_wht_mul_7"
else
  folder=build/pnr
  list="oyx_regs oyx_job oyx_dma oyx_aug oyx_rsqrt oyx_qrd_rest oyx_qrd_lane oyx_filt
    oyx_fbuf oyx_eq_rest oyx_eq_mac_rest oyx_eq_mul_lo oyx_eq_mul_hi oyx_demap oyx_pack"
  shared=""
  wht_parts="oyx_wht_rest oyx_wht_stage oyx_wht_factor_rest oyx_wht_factor_seq oyx_wht_mac_rest
    oyx_wht_mul_lo oyx_wht_mul_hi"
fi
pending=""
if [ -z "$wht_parts" ]; then
  pending=oyx_wht
fi
work=$root/$folder
max_cells=${PNR_MAX_CELLS:-40000}
units=${PNR_UNITS:-"$list ${wht_parts:-$pending}"}

listed() {
  case " $(echo $2) " in
    *" $1 "*) return 0 ;;
  esac
  return 1
}

# Commit of the RTL, cut and constraints, with a mark when the work tree changed them
rtl_commit() {
  local commit
  commit=$(git rev-parse --short HEAD 2>/dev/null) || {
    echo unknown
    return
  }
  if [ -n "$(git status --porcelain -- rtl syn/config.mk syn/cut.tcl syn/constraint.sdc 2>/dev/null)" ]; then
    commit="$commit+changes"
  fi
  echo "$commit"
}

# The commit a unit was laid out on, or current when its RTL, cut and
# constraints are those checked out
layout_commit() {
  local file=$1/logs/asap7/$2/base/rtl_commit commit path
  if [ ! -f "$file" ]; then
    echo unrecorded
    return
  fi
  commit=$(cat "$file")
  for path in rtl syn/config.mk syn/cut.tcl syn/constraint.sdc; do
    if [ "$(git rev-parse -q --verify "$commit:$path" 2>/dev/null)" != \
      "$(git rev-parse -q --verify "HEAD:$path" 2>/dev/null)" ]; then
      echo "$commit"
      return
    fi
  done
  echo current
}

# Print the table of routed units from their reports, and fail on a unit
# without one
table() {
  local unit from layout log line missing=0
  printf '%-19s %7s %6s %6s %8s %6s %8s %5s %9s %9s %9s %9s %-6s %-10s %s\n' unit cells ports \
    macros area_um2 util unrouted drc setup_wc hold_wc setup_bc hold_bc result rtl layout
  for unit in $units; do
    if listed "$unit" "$pending"; then
      printf '%-19s %s\n' "$unit" "no parts named for this build"
      missing=1
      continue
    fi
    from=$work
    layout="this build"
    if listed "$unit" "$shared"; then
      from=$root/build/pnr
      layout="8-antenna build, same netlist"
    fi
    log=$from/logs/asap7/$unit/base/pnr_report.log
    line=$(grep -h '^pnr: summary ' "$log" 2>/dev/null | tail -1 || true)
    if [ -z "$line" ]; then
      printf '%-19s %s\n' "$unit" "no report ($layout)"
      missing=1
      continue
    fi
    set -- $line
    shift 2
    printf '%-19s %7s %6s %6s %8s %5s%% %8s %5s %9s %9s %9s %9s %-6s' "$@"
    printf ' %-10s %s\n' "$(layout_commit "$from" "$unit")" "$layout"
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
  if listed "$unit" "$pending"; then
    echo "pnr: $unit has no parts named for this build and is not laid out"
    failed="$failed $unit"
    continue
  fi
  if listed "$unit" "$shared"; then
    echo "pnr: $unit keeps the layout of the 8-antenna build, whose netlist is the same"
    continue
  fi
  log=$work/pnr_$unit.log
  : >"$log"
  rm -f "$work/logs/asap7/$unit/base/pnr_report.log"
  mkdir -p "$work/logs/asap7/$unit/base"
  rtl_commit >"$work/logs/asap7/$unit/base/rtl_commit"
  echo "pnr: $unit on $(cat "$work/logs/asap7/$unit/base/rtl_commit"), log in $folder/pnr_$unit.log"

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
