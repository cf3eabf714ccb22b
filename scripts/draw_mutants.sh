#!/usr/bin/env bash
# Draws the one-line RTL faults of the mutant table with shuf, once
set -euo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
count_each="${1:-15}"
if [[ -e "$table" ]]; then
  echo "draw_mutants: $table exists; the table is drawn once" >&2
  exit 1
fi

# Operators in the order they are tried on a drawn line, old@new
control_ops=(' == @ != ' ' != @ == ' ' && @ || ' ' || @ && ' "1'b1@1'b0" "1'b0@1'b1")
data_ops=(' + @ - ' ' - @ + ' ' & @ | ' ' | @ & ' ' > @ >= ' ' < @ <= ')

units=$(ls rtl/klv_*.sv | grep -vE 'klv_pkg|_checker|klv_router\.sv|klv_tile\.sv')

candidates() {
  local pattern="$1"
  for file in $units; do
    awk -v f="$file" -v pat="$pattern" '
      /^\s*\/\// { next }
      /rst_n|assert|\$|^\s*(input|output|logic|localparam|parameter|typedef|import)\b/ { next }
      $0 ~ pat { print f ":" NR }' "$file"
  done
}

seed_stream() { yes "kelvin-rtr mutant draw $1"; }

draw() {
  local kind="$1" pattern="$2"
  candidates "$pattern" | shuf -n "$count_each" --random-source=<(seed_stream "$kind")
}

test_for() {
  case "$1" in
    *route*) echo routing ;;
    *input_front*) echo framing_errors ;;
    *regs*) echo allotment_sum ;;
    *) echo random_lengths_backpressure ;;
  esac
}

emit() {
  local kind="$1" location="$2"
  shift 2
  local file=${location%%:*} line=${location##*:}
  local text
  text=$(sed -n "${line}p" "$file")
  for op in "$@"; do
    local old=${op%%@*} new=${op##*@}
    if [[ "$text" == *"$old"* ]]; then
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$kind" "$old" "$new" "$(test_for "$file")"
      id=$((id + 1))
      return
    fi
  done
}

{
  echo "# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product."
  printf 'id\tfile\tline\tkind\told\tnew\ttest\n'
  id=1
  for location in $(draw control ' == | != | && | \|\| |1.b[01]'); do
    emit control "$location" "${control_ops[@]}"
  done
  for location in $(draw data ' \+ | - | & | \| | > | < '); do
    emit data "$location" "${data_ops[@]}"
  done
} > "$table"
echo "draw_mutants: wrote $(grep -c '^M' "$table") rows to $table"
