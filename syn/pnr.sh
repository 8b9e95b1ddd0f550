#!/usr/bin/env bash
# Lay out the units of the engine and check every layout
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
list=$repo/syn/units.txt
jobs=${PNR_JOBS:-1}
cores=${PNR_CORES:-$(($(nproc) / jobs > 0 ? $(nproc) / jobs : 1))}
export TMPDIR=/tmp

# Take the units named, or every unit of the list
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  mapfile -t units < <(grep -v -e '^\s*#' -e '^\s*$' "$list" | awk '{print $1}')
fi

# Print the parameters the engine gives a unit
unit_params() {
  awk -v unit="$1" '$1 == unit { $1 = ""; sub(/^ /, ""); print; found = 1 }
    END { exit !found }' <(grep -v '^\s*#' "$list")
}

# Lay out one unit, then check its routing, DRC, timing and reset
lay_out() {
  local unit=$1 params work log check
  if ! params=$(unit_params "$unit"); then
    echo "pnr: $unit FAILED, not in ${list#"$repo"/}"
    return 1
  fi
  work=$repo/build/pnr/$unit
  log=$work/pnr.log
  check=$work/check.txt
  # Start from an empty folder, unless PNR_KEEP=1 keeps earlier results
  if [ "${PNR_KEEP:-0}" != 1 ]; then
    rm -rf "$work"
  fi
  mkdir -p "$work"
  : >"$log"

  # Split flow settings (NAME=value) from parameters
  local settings=() top_params=() word
  for word in $params; do
    if [[ $word == *=* ]]; then
      settings+=("$word")
    else
      top_params+=("$word")
    fi
  done
  local flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk"
    SYN_TOP="$unit" WORK_HOME="$work" NUM_CORES="$cores" VERILOG_TOP_PARAMS="${top_params[*]}"
    "${settings[@]}")

  # Run the flow from synthesis to the final layout
  echo "pnr: $unit: laying out on $cores cores into ${work#"$repo"/}"
  if ! "${flow[@]}" finish >>"$log" 2>&1; then
    echo "pnr: $unit FAILED in the flow, see ${log#"$repo"/}"
    grep -E "^\[ERROR|^Error|ERROR:" "$log" | head -5 || true
    return 1
  fi

  # Read the final layout back and report it
  echo "pnr: $unit: checking"
  if ! "${flow[@]}" run RUN_SCRIPT="$repo/syn/pnr_check.tcl" RUN_LOG_NAME_STEM=pnr_check \
    >"$check" 2>&1; then
    echo "pnr: $unit FAILED in the check, see ${check#"$repo"/}"
    return 1
  fi

  # Fail on a missing figure, an unrouted net, a DRC violation or negative slack
  local failed=0 name value
  for name in "cells" "unrouted nets" "drc violations" "setup slack WC" "hold slack WC" \
    "setup slack BC" "hold slack BC"; do
    value=$(sed -n "s/^pnr: $name  *\([^ ]*\).*/\1/p" "$check" | tail -1)
    if [ -z "$value" ]; then
      echo "pnr: $unit: figure '$name' missing"
      failed=1
    elif [[ $name == *slack* ]]; then
      if ! awk -v v="$value" 'BEGIN { exit !(v ~ /^-?[0-9.]+$/ && v + 0 >= 0) }'; then
        echo "pnr: $unit: $name $value ps"
        failed=1
      fi
    elif [ "$name" != cells ] && [ "$value" != 0 ]; then
      echo "pnr: $unit: $name $value"
      failed=1
    fi
  done
  grep "^pnr: " "$check" | sed "s/^pnr: /pnr: $unit: /"

  # Leave reset from X in Icarus with every control output known
  if ! python3 "$repo/syn/gate_reset.py" --unit "$unit" --netlist "$work/results/asap7/$unit/base/6_final.v" \
    --work "$work/gate" >"$work/gate.log" 2>&1; then
    echo "pnr: $unit: reset from X FAILED, see ${work#"$repo"/}/gate.log"
    tail -5 "$work/gate.log" || true
    failed=1
  else
    tail -1 "$work/gate.log" | sed "s/^/pnr: $unit: /"
  fi

  if [ $failed -ne 0 ]; then
    echo "pnr: $unit FAILED"
    return 1
  fi
  echo "pnr: $unit passed"
}

# Lay out the units, jobs at a time
status=0
declare -A pids=()
for unit in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  lay_out "$unit" &
  pids[$unit]=$!
done
passed=()
failed=()
for unit in "${units[@]}"; do
  if wait "${pids[$unit]}"; then
    passed+=("$unit")
  else
    failed+=("$unit")
    status=1
  fi
done

# Run one two-engine test with the final netlists in place of their units' RTL
netlists=()
for unit in "${units[@]}"; do
  netlist=$repo/build/pnr/$unit/results/asap7/$unit/base/6_final.v
  if [ -f "$netlist" ]; then
    netlists+=("$unit=$netlist")
  fi
done
if [ "${PNR_GATE_TOP:-1}" = 0 ]; then
  echo "pnr: two-engine test on the netlists FAILED: not run (PNR_GATE_TOP=0)"
  status=1
elif [ ${#netlists[@]} -eq 0 ]; then
  echo "pnr: two-engine test on the netlists FAILED: no final netlist"
  status=1
else
  echo "pnr: two-engine test ${PNR_GATE_TEST:-latency} on ${#netlists[@]} netlists"
  if ! python3 "$repo/syn/gate_top.py" --bench "${PNR_GATE_TEST:-latency}" \
    --build-jobs "${PNR_GATE_JOBS:-2}" "${netlists[@]}"; then
    echo "pnr: two-engine test on the netlists FAILED"
    status=1
  fi
fi

if [ ${#failed[@]} -ne 0 ]; then
  echo "pnr: ${#passed[@]} passed, ${#failed[@]} failed: ${failed[*]}"
else
  echo "pnr: ${#passed[@]} passed, 0 failed"
fi
exit $status
