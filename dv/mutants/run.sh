#!/bin/bash
# Runs faults of dv/mutants/table.tsv, each on its own copy of rtl/
# Usage: dv/mutants/run.sh [ID ...]   (no ID: every row; SIM=verilator as for make test)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
results=build/mutants/results.tsv
times=build/mutants/times.tsv
mkdir -p build/mutants
[ -f "$results" ] || printf 'id\tresult\treason\n' > "$results"

# A tree that shares everything with the checkout except rtl/ and build/
make_tree() {
  local tree=$1 entry
  rm -rf "$tree"
  mkdir -p "$tree/build"
  for entry in "$root"/*; do
    case "$(basename "$entry")" in
      rtl | build) ;;
      *) ln -s "$entry" "$tree/$(basename "$entry")" ;;
    esac
  done
  cp -r "$root/rtl" "$tree/rtl"

  # Compile cache of the baseline, as hard links, so the simulator can reuse
  # the unchanged part of the build. It replaces an entry by writing a new file,
  # never into the old one, so the baseline's cache stays as it was.
  if [ -d "$root/build/test/sim_cache" ]; then
    mkdir -p "$tree/build/test"
    cp -al "$root/build/test/sim_cache" "$tree/build/test/sim_cache"
  fi
}

# killed, survived, error or timeout, from the test runner's verdict and log
classify() {
  local out=$1 log=$2
  if grep -q '^PASS ' "$out"; then
    echo survived
  elif grep -Eq 'timed out|timeout after' "$out"; then
    echo timeout
  elif grep -q 'build exit status' "$out"; then
    echo error
  elif [ -f "$log" ] && grep -Eq '^\s*TEST FAILED\s*$|Assertion failed|^ERROR: ' "$log"; then
    echo killed
  else
    echo error
  fi
}

# The test must pass on the unchanged RTL, once per test
baseline() {
  local test=$1 mark=build/mutants/baseline/$1
  mkdir -p build/mutants/baseline
  if [ ! -f "$mark" ]; then
    if make --no-print-directory test T="$test" > "$mark.log" 2>&1; then echo pass > "$mark"; else echo fail > "$mark"; fi
  fi
  [ "$(cat "$mark")" = pass ]
}

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$7
  local tree=build/mutants/$id/tree result reason start
  if [ "$test" = - ]; then
    printf '%s\terror\tno test holds %s\n' "$id" "$file" | tee -a "$results"
    return
  fi
  if ! baseline "$test"; then
    printf '%s\terror\t%s fails without the fault\n' "$id" "$test" | tee -a "$results"
    return
  fi
  make_tree "$tree"
  OLD="$old" NEW="$new" LINE="$line" python3 - "$tree/$file" <<'EOF'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
# Edits above a row move its line, so the row follows its text to the
# nearest line that holds it, at most 40 lines away
if number >= len(lines) or os.environ["OLD"] not in lines[number]:
    found = [n for n, text in enumerate(lines) if os.environ["OLD"] in text]
    found = [n for n in found if abs(n - number) <= 40]
    if not found:
        sys.exit(f"{path}:{number + 1} no longer holds the old text")
    number = min(found, key=lambda n: abs(n - number))
lines[number] = lines[number].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))
EOF
  if [ $? -ne 0 ]; then
    printf '%s\terror\tstale row\n' "$id" | tee -a "$results"
    return
  fi
  start=$SECONDS
  (cd "$tree" && make --no-print-directory test T="$test") > "build/mutants/$id/make.log" 2>&1
  printf '%s\t%d\n' "$id" $((SECONDS - start)) >> "$times"
  result=$(classify "build/mutants/$id/make.log" "$tree/build/test/$test.log")
  reason=$(grep -E '^(PASS|FAIL) ' "build/mutants/$id/make.log" | head -1)
  printf '%s\t%s\t%s\n' "$id" "$result" "$reason" | tee -a "$results"
}

ids=("$@")
while IFS=$'\t' read -r id file line old new unit test; do
  [ "$id" = id ] && continue
  if [ ${#ids[@]} -gt 0 ] && [[ ! " ${ids[*]} " =~ " $id " ]]; then continue; fi
  run_row "$id" "$file" "$line" "$old" "$new" "$unit" "$test"
done < "$table"
