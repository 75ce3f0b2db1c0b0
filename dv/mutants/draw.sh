#!/usr/bin/env bash
# Draws planted-bug lines from the RTL once and appends them to mutants.tsv.
# Usage: draw.sh COUNT SEED   (half the rows from control lines, half from datapath lines)
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:?count}
seed=${2:?seed}
table=dv/mutants/mutants.tsv
half=$((count / 2))

# Operators, tried in this order on a drawn line; the first that applies is used
old_ops=('==' '!=' '&&' '||' ' + ' ' - ' ' < ' ' >= ' ' > ' "1'b1" "1'b0" ' & ' ' | ' ' ^ ' '~')
new_ops=('!=' '==' '||' '&&' ' - ' ' + ' ' <= ' ' > ' ' >= ' "1'b0" "1'b1" ' | ' ' & ' ' | ' '')

candidates() {
  # Logic lines of the shipped RTL, without declarations, comments and assertions
  grep -nE "$1" rtl/{core,mem,epoch,recovery,bus,safety,sensor,actuator}/*.sv \
    | grep -vE ':\s*//|DOR_ASSERT|DOR_COVER|assert|localparam|parameter|^\S+:[0-9]+:\s*(input|output|logic|typedef)' \
    || true
}

control='(if \(|case|state|valid|ready|_en|enable|busy|stall|flush|done|\?)'
datapath='(assign|<=|=).*( \+ | - |\^| & | \| )'

pick() {
  local kind=$1 pattern=$2 n=$3
  candidates "$pattern" | shuf -n "$((n * 4))" --random-source=<(yes "$seed$kind") |
  while IFS= read -r row; do
    local file=${row%%:*} rest=${row#*:}
    local line=${rest%%:*} text=${rest#*:}
    for index in "${!old_ops[@]}"; do
      local old=${old_ops[$index]} new=${new_ops[$index]}
      if [[ "$text" == *"$old"* ]]; then
        local mutated=${text/"$old"/"$new"}
        printf '%s\t%s\t%s\t%s\t%s\n' "$kind" "$file" "$line" "$text" "$mutated"
        break
      fi
    done
  done | awk -F'\t' '!seen[$2 FS $3]++' | head -n "$n"
}

{
  pick control "$control" "$half"
  pick datapath "$datapath" "$((count - half))"
} > build_draw.tmp

[ -f "$table" ] || printf 'id\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
start=$(($(wc -l < "$table")))
n=$start
while IFS=$'\t' read -r kind file line old new; do
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$n" "$kind" "$file" "$line" "$old" "$new" "-" >> "$table"
  n=$((n + 1))
done < build_draw.tmp
rm -f build_draw.tmp
echo "drew $((n - start)) rows into $table"
