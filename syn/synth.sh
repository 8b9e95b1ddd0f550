#!/usr/bin/env bash
# Synthesize and time one top
set -euo pipefail

top=${1:-gdr_engine}
repo=$(cd "$(dirname "$0")/.." && pwd)
work=$repo/build/syn/$top
log=$work/synth.log
# Give a unit the parameters the engine gives it
params=$(awk -v unit="$top" '$1 == unit { for (i = 2; i <= NF; i++) if ($i !~ /=/) printf "%s ", $i }' \
  <(grep -v '^\s*#' "$repo/syn/units.txt"))
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk"
  SYN_TOP="$top" WORK_HOME="$work" NUM_CORES="${SYN_CORES:-2}" VERILOG_TOP_PARAMS="$params")

mkdir -p "$work"
: >"$log"
export TMPDIR=/tmp

# Synthesize with Yosys
echo "synth: $top: synthesizing into ${work#"$repo"/}"
if ! "${flow[@]}" synth >>"$log" 2>&1; then
  echo "synth: $top FAILED in synthesis, see $log"
  grep -E "ERROR|Error" "$log" | head -20 || true
  exit 1
fi

# Time the netlist in OpenROAD
echo "synth: $top: timing"
report=$work/report.txt
if ! "${flow[@]}" run RUN_SCRIPT="$repo/syn/report.tcl" RUN_LOG_NAME_STEM=syn_report >"$report" 2>&1; then
  echo "synth: $top FAILED in timing, see $report"
  exit 1
fi

# Check every section is present
missing=0
for section in "cells" "cell area" "macros" "macro area" "worst setup slack" \
  "total negative slack" "worst path start" "worst path end" "register to register" \
  "input to register" "register to output" "input to output" \
  "failing endpoints" "report"; do
  if ! grep -q "^syn: $section " "$report"; then
    echo "synth: $top: section '$section' missing"
    missing=1
  fi
done
if [ $missing -ne 0 ] || grep -q "^\[ERROR" "$report"; then
  echo "synth: $top FAILED, see $report"
  grep -E "^\[ERROR|^Error" "$report" | head -10 || true
  exit 1
fi

grep "^syn: " "$report"
echo "synth: $top done"
