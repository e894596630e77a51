#!/usr/bin/env bash
# Run every mutant of the table against its test
#
# Each mutant is applied to a copy of the repository under build/mutants/<id>/. It is killed
# when its test fails, including by the testbench's cycle watchdog. A mutant that does not
# build, whose line is gone, or whose run hits the wall-clock limit is not a kill.
#
# "run.sh one <id>" runs a single mutant, as the mutant-<id> goals of the Makefile do, and
# MUTANT_KEEP=1 keeps the outcomes already in build/mutants and runs only the others.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_SECONDS:-2400}
root=$(realpath -m "${MUTANT_ROOT:-build/mutants}")
mkdir -p "$root"

# Share the compiler cache of the main build, so that a mutant recompiles only what it changed
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

# Keep each mutant build to one job, because the mutants themselves fill the cores
unset MAKEFLAGS MFLAGS MAKELEVEL

run_one() {
  local id=$1 class=$2 unit=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local dir=$root/$id start=$SECONDS outcome
  rm -rf "$dir"
  mkdir -p "$dir/build"
  cp -a rtl dv model syn Makefile "$dir"/

  # Start from the unit's own build, so that its vectors are reused. Copies keep their
  # timestamps, so make rebuilds only what depends on the mutated file.
  if [ -d "build/$unit" ]; then
    cp -a "build/$unit" "$dir/build/"
  fi

  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    echo "$id gone" | tee "$dir/outcome"
    rm -rf "$dir/build"
    return
  fi
  OLD="$old" NEW="$new" python3 - "$dir/$file" "$line" <<'PYTHON'
import os, sys
path, line = sys.argv[1], int(sys.argv[2])
lines = open(path).read().split("\n")
lines[line - 1] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PYTHON
  if ! timeout "$limit" make -C "$dir" BUILD=build COMPILE_JOBS=1 "build-$unit" > "$dir/build.log" 2>&1; then
    echo "$id nobuild" | tee "$dir/outcome"
    rm -rf "$dir/build"
    return
  fi
  timeout "$limit" make -C "$dir" BUILD=build COMPILE_JOBS=1 "$test" > "$dir/test.log" 2>&1
  local status=$?
  if [ $status -eq 124 ]; then
    outcome=timeout
  elif [ $status -ne 0 ]; then
    outcome=killed
  else
    outcome=survived
  fi
  echo "$id $outcome" | tee "$dir/outcome"
  echo "$id $((SECONDS - start))" >> "$root/seconds.txt"
  # Drop the mutant's build once it has an outcome, keeping its logs. The builds of all the
  # mutants together are larger than the disk of some machines that run CI.
  rm -rf "$dir/build"
}
export -f run_one
export root limit

if [ ! -s "$table" ]; then
  echo "mutant table $table is missing or empty" >&2
  exit 1
fi

# Run one mutant alone
if [ "${1:-}" = one ]; then
  row=$(awk -F'\t' -v id="${2:-}" '/^M/ && $1 == id' "$table")
  if [ -z "$row" ]; then
    echo "mutant ${2:-} is not in $table" >&2
    exit 1
  fi
  IFS=$'\t' read -r id class unit file line old new test <<< "$row"
  run_one "$id" "$class" "$unit" "$file" "$line" "$old" "$new" "$test"
  exit 0
fi

# Optionally keep the rows of some units only (MUTANT_UNITS="ldpc chan")
rows=$(grep '^M' "$table")
if [ -n "${MUTANT_UNITS+set}" ]; then
  rows=$(awk -F'\t' -v units=" ${MUTANT_UNITS} " 'index(units, " " $3 " ")' <<<"$rows")
fi
if [ -z "$rows" ]; then
  echo "no mutants selected"
  echo "0 passed, 0 failed"
  exit 0
fi

# Start the slowest units first, so that no long run is left for the end
order=${MUTANT_ORDER:-cpl match ldpc ladder}
rows=$(awk -F'\t' -v order=" $order " '{ key = index(order, " " $3 " "); print (key ? key : 999) "\t" $0 }' \
  <<<"$rows" | sort -t$'\t' -k1,1n -s | cut -f2-)

# Drop the outcomes of an earlier run, unless they are to be kept
if [ "${MUTANT_KEEP:-0}" != 1 ]; then
  rm -f "$root/seconds.txt" "$root"/M*/outcome
fi
pending=$(while IFS=$'\t' read -r id rest; do
  [ -s "$root/$id/outcome" ] || printf '%s\t%s\n' "$id" "$rest"
done <<<"$rows")

# Run the mutants without an outcome
echo "running $(grep -c '^M' <<<"$pending") of $(grep -c '^M' <<<"$rows") mutants, $jobs at a time"
grep '^M' <<<"$pending" | while IFS=$'\t' read -r id class unit file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$class" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -r -n 8 -P "$jobs" bash -c 'run_one "$@"' _

# Gather the outcomes of every selected row
cut -f1 <<<"$rows" | while read -r id; do
  [ -s "$root/$id/outcome" ] && cat "$root/$id/outcome"
done > "$root/results.txt"
killed=$(grep -c ' killed$' "$root/results.txt")
bad=0
while read -r id outcome; do
  [ "$outcome" = killed ] && continue
  if grep -q "^$id	" "$waivers" 2>/dev/null; then
    echo "$id $outcome (waived: $(grep "^$id	" "$waivers" | cut -f2))"
  else
    echo "$id $outcome"
    bad=$((bad + 1))
  fi
done < "$root/results.txt"
# Count a mutant without an outcome as failed
expected=$(grep -c '^M' <<<"$rows")
reported=$(wc -l < "$root/results.txt")
if [ "$reported" -ne "$expected" ]; then
  echo "$((expected - reported)) mutants gave no outcome"
  bad=$((bad + expected - reported))
fi
# Allow at most two waivers
waived=$(grep -c '^M' "$waivers" 2>/dev/null || true)
if [ "${waived:-0}" -gt 2 ]; then
  echo "$waived waived mutants, at most 2 are allowed"
  bad=$((bad + 1))
fi
echo "$killed passed, $bad failed"
[ "$bad" -eq 0 ]
