#!/usr/bin/env bash
# Lint each top with Verilator and slang, alone and with the bound checkers
set -euo pipefail

if [ $# -eq 0 ]; then
  echo "lint: no top given" >&2
  exit 1
fi

design=(-f rtl/gdr_engine.f)
checked=(-f rtl/gdr_engine.f -f rtl/gdr_chk.f)

# The ASAP7 build swaps large arrays for macros, defined here by their models
macros=(dv/models/*.sv)
failed=()

run() {
  local label=$1
  shift
  echo "lint: $label"
  if ! "$@"; then
    failed+=("$label")
  fi
}

for top in "$@"; do
  run "verilator $top" verilator --lint-only --quiet -Wall "${design[@]}" --top-module "$top"
  run "verilator $top with checkers" verilator --lint-only --quiet -Wall "${checked[@]}" --top-module "$top"
  run "slang $top" slang -q -Werror "${design[@]}" --top "$top"
  run "slang $top with checkers" slang -q -Werror "${checked[@]}" --top "$top"
  run "verilator $top with macros" verilator --lint-only --quiet -Wall +define+GDR_ASAP7_MACROS \
    "${design[@]}" "${macros[@]}" --top-module "$top"
  run "slang $top with macros" slang -q -Werror -DGDR_ASAP7_MACROS "${design[@]}" "${macros[@]}" \
    --top "$top"
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "lint: ${#failed[@]} failed: ${failed[*]}"
  exit 1
fi
echo "lint: clean"
