#!/bin/bash
# Draws one-line faults in rtl/units/*.v into dv/mutants/table.tsv
# Usage: dv/mutants/draw.sh COUNT [SEED]
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?usage: draw.sh COUNT [SEED]}
seed=${2:-1}
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
work=build/mutants/draw
mkdir -p "$work"

# Fixed random stream for shuf, made from the seed alone
random="$work/random_$seed.bin"
python3 -c "import hashlib,sys; sys.stdout.buffer.write(b''.join(hashlib.sha256(f'$seed-{i}'.encode()).digest() for i in range(1<<15)))" > "$random"

# Test of a file: the first suite line whose file list holds it
expand_list() {
  local line
  while read -r line; do
    case "$line" in
      -f\ *) expand_list "${line#-f }" ;;
      +* | '' | \#*) ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

test_for() {
  local suite name top list rest
  for suite in dv/tests/suite_*.txt; do
    while read -r name top list rest; do
      [[ -z "$name" || "$name" == \#* || ! -f "$list" ]] && continue
      if expand_list "$list" | grep -x "$1" > /dev/null; then
        echo "$name"
        return
      fi
    done < "$suite"
  done
  echo "-"
}

# Lines that carry logic outside reset branches, split into control and datapath
awk '
  FNR == 1 { reset_indent = -1 }
  reset_indent >= 0 {
    match($0, /^[[:space:]]*/)
    if (RLENGTH == reset_indent && $0 ~ /^[[:space:]]*end/) reset_indent = -1
    next
  }
  /if \(!rst_n\)/ { match($0, /^[[:space:]]*/); reset_indent = RLENGTH; next }
  /^[[:space:]]*\/\// { next }
  /localparam|parameter|^[[:space:]]*(input|output|wire|reg|integer|genvar)[[:space:]]/ { next }
  /^[[:space:]]*\./ { next }
  /(<=|assign .* =|if \(|case \()/ {
    kind = ($0 ~ /if \(|case \(|state|valid|ready|pend|busy|done|_en/) ? "control" : "data"
    text = $0
    sub(/^[[:space:]]+/, "", text)
    print kind "\t" FILENAME "\t" FNR "\t" text
  }
' rtl/units/*.v > "$work/sites.tsv"

# Fault operators, tried from a place drawn for each line until one changes it
operators=(
  's/ == / != /'
  's/ != / == /'
  's/ \&\& / || /'
  's/ || / \&\& /'
  's/ \& / | /'
  's/ | / \& /'
  's/ + / - /'
  's/ - / + /'
  "s/1'b0/1'b1/"
  "s/1'b1/1'b0/"
  's/if (\(.*\)) begin/if (!(\1)) begin/'
  's/ \(\&\&\|||\) !\?[A-Za-z_][A-Za-z0-9_]*\(\[[^]]*\]\)\?//'
  's/\([^<]\) < \([^=]\)/\1 <= \2/'
  's/\([^<]\) > \([^=]\)/\1 >= \2/'
  's/ >= / > /'
)

half=$(((count + 1) / 2))
{
  grep -P '^control\t' "$work/sites.tsv" | shuf --random-source="$random" | sed -n "1,$((half * 4))p"
  grep -P '^data\t' "$work/sites.tsv" | shuf --random-source="$random" | sed -n "1,$((half * 4))p"
} > "$work/candidates.tsv"

printf 'id\tfile\tline\told\tnew\tunit\ttest\n' > "$table"
id=0
taken_control=0
taken_data=0
while IFS=$'\t' read -r kind file line text && [ $id -lt "$count" ]; do
  if [ "$kind" = control ] && [ $taken_control -ge $half ]; then continue; fi
  if [ "$kind" = data ] && [ $taken_data -ge $((count - half)) ]; then continue; fi
  new=""
  start=$(printf '%s %s %s' "$seed" "$file" "$line" | cksum | cut -d' ' -f1)
  for step in $(seq 0 $((${#operators[@]} - 1))); do
    op=$(((start + step) % ${#operators[@]}))
    candidate=$(printf '%s\n' "$text" | sed "${operators[$op]}")
    if [ "$candidate" != "$text" ]; then
      new=$candidate
      break
    fi
  done
  [ -z "$new" ] && continue
  id=$((id + 1))
  if [ "$kind" = control ]; then taken_control=$((taken_control + 1)); else taken_data=$((taken_data + 1)); fi
  unit=$(basename "$file" .v)
  printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$text" "$new" "$unit" "$(test_for "$file")" >> "$table"
done < "$work/candidates.tsv"

echo "$id faults in $table ($taken_control control, $taken_data datapath)"
