#!/usr/bin/env bash
# Run the elaboration checks on each top
set -euo pipefail

if [ $# -eq 0 ]; then
  echo "elab: no top given" >&2
  exit 1
fi

mkdir -p build/elab
failed=()
for top in "$@"; do
  log=build/elab/$top.log
  echo "elab: $top"

  # Ask slang first, because read_slang ties undriven variables to x
  if ! slang -q -Werror -Winferred-latch -Wunassigned-variable -Wundriven-port \
    -f rtl/gdr_engine.f --top "$top"; then
    echo "elab: $top FAILED in slang"
    failed+=("$top")
    continue
  fi

  if GDR_ELAB_TOP=$top yosys -q -l "$log" -c syn/elab.tcl >/dev/null 2>&1; then
    echo "elab: $top clean"
  else
    echo "elab: $top FAILED, see $log"
    grep -E -i "error|warning|latch|loop|driver" "$log" | head -20 || true
    failed+=("$top")
  fi
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "elab: ${#failed[@]} failed: ${failed[*]}"
  exit 1
fi
