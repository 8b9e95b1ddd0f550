#!/usr/bin/env bash
# Build and run every rumur model, five minutes each
set -euo pipefail

mkdir -p build/rumur
shopt -s nullglob
models=(dv/rumur/*.m)
if [ ${#models[@]} -eq 0 ]; then
  echo "model: no model in dv/rumur" >&2
  exit 1
fi

failed=()
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  echo "model: $name"
  if rumur --output "build/rumur/$name.c" "$model" &&
    cc -O2 -mcx16 -o "build/rumur/$name" "build/rumur/$name.c" -lpthread &&
    timeout 300 "build/rumur/$name"; then
    echo "model: $name passed"
  else
    echo "model: $name FAILED"
    failed+=("$name")
  fi
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "model: ${#failed[@]} failed: ${failed[*]}"
  exit 1
fi
