#!/usr/bin/env bash
# Apply each mutant to its own copy of the repository and run its test. Only a
# failing test or its cycle watchdog kills a mutant; a wall-clock time-out does not.
# A row whose test is eqy is instead proved equivalent to the original module.
#   run.sh              every row
#   run.sh --ci         rows of the units in ci_units.txt
#   run.sh UNIT...      rows of the given units
#   run.sh --one ID     one row (used by the parallel runner)
set -euo pipefail

table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
out=build/mutants
max_waivers=2

rows() {
  grep -v -e '^#' -e '^id	' "$table" | grep -v '^$' || true
}

# Prove a row equivalent with eqy: the file's module in the product against the copy.
# Partitions that plain SAT cannot finish in 20 s, such as wide shifters, go to PDR.
prove_one() {
  local id=$1 file=$2 copy=$3
  local top dir
  top=$(basename "$file" .sv)
  dir=$(realpath "$out")/$id.eqy
  rm -rf "$dir"
  mkdir -p "$dir"
  sed "s|^rtl/|$PWD/rtl/|" rtl/gdr_engine.f >"$dir/gold.f"
  sed "s|^rtl/|$(realpath "$copy")/rtl/|" rtl/gdr_engine.f >"$dir/gate.f"
  cat >"$dir/$id.eqy" <<EOF
[gold]
read_slang -f $dir/gold.f --top $top
prep -top $top

[gate]
read_slang -f $dir/gate.f --top $top
prep -top $top

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
depth 2
engine abc pdr
EOF
  echo "mutants: $id proving $top equivalent with eqy"
  if (cd "$dir" && timeout 1800 eqy -j 2 -f "$id.eqy") >"$out/$id.log" 2>&1; then
    echo "equivalent" >"$out/$id.result"
  else
    echo "not-proved" >"$out/$id.result"
  fi
}

# Run one row: copy, check the line, apply, test
run_one() {
  local id=$1 unit file line old new test control
  IFS=$'\t' read -r id unit file line old new test control < <(rows | awk -F'\t' -v id="$id" '$1 == id')
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"

  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "line-gone" >"$out/$id.result"
    return
  fi
  NEW=$new awk -v n="$line" 'NR == n { match($0, /^[ ]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" >"$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"

  if [ "$test" = "eqy" ]; then
    prove_one "$id" "$file" "$copy"
    rm -rf "$copy"
    return
  fi

  (cd "$copy" && python3 dv/scripts/run_tests.py --jobs 1 --timeout 1800 "$test") >"$out/$id.log" 2>&1 || true
  case $(cat "$copy/build/test/$test/status" 2>/dev/null || echo missing) in
    pass) echo "survived" >"$out/$id.result" ;;
    fail) echo "killed" >"$out/$id.result" ;;
    timeout) echo "timed-out" >"$out/$id.result" ;;
    build-error) echo "no-build" >"$out/$id.result" ;;
    *) echo "no-result" >"$out/$id.result" ;;
  esac
  rm -rf "$copy"
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

# Select rows
units=()
if [ "${1:-}" = "--ci" ]; then
  mapfile -t units < <(grep -v -e '^#' -e '^$' dv/mutants/ci_units.txt)
  if [ ${#units[@]} -eq 0 ]; then
    echo "mutants: no unit in dv/mutants/ci_units.txt" >&2
    exit 1
  fi
elif [ $# -gt 0 ]; then
  units=("$@")
fi
if [ ${#units[@]} -eq 0 ]; then
  mapfile -t ids < <(rows | cut -f1)
else
  mapfile -t ids < <(rows | awk -F'\t' -v list=" ${units[*]} " 'index(list, " " $2 " ") { print $1 }')
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no row selected" >&2
  exit 1
fi

# Check the waiver list
waived=$(grep -v -e '^#' -e '^$' "$waivers" 2>/dev/null | cut -f1 | tr '\n' ' ' || true)
if [ "$(wc -w <<<"$waived")" -gt $max_waivers ]; then
  echo "mutants: more than $max_waivers waivers in $waivers" >&2
  exit 1
fi

mkdir -p "$out"
echo "mutants: running ${#ids[@]} rows, $(nproc) at a time"
printf '%s\n' "${ids[@]}" | xargs -P "$(nproc)" -I{} bash "$0" --one {}

# Report
bad=0
declare -A totals=()
for id in "${ids[@]}"; do
  result=$(cat "$out/$id.result" 2>/dev/null || echo no-result)
  row=$(rows | awk -F'\t' -v id="$id" '$1 == id { print $2 " " $3 ":" $4 " [" $5 "] -> [" $6 "], test " $7 }')
  note=""
  case $result in
    killed | equivalent) ;;
    survived)
      if [[ " $waived " == *" $id "* ]]; then
        note=" (waived)"
      else
        bad=1
      fi
      ;;
    *) bad=1 ;;
  esac
  totals[$result]=$((${totals[$result]:-0} + 1))
  echo "mutants: $id $result$note: $row"
done
summary=""
for result in "${!totals[@]}"; do
  summary+="${totals[$result]} $result, "
done
echo "mutants: ${summary%, }"
exit $bad
