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

# A row's catching test is its unit testbench where the file has one, else a top-level test
test_for() {
  case "$1" in
    *input_buffer*) echo tb_input_buffer ;;
    *input_front*) echo tb_klv_input_front ;;
    *vc_buffer*) echo tb_vc_buffer ;;
    *subswitch_alloc* | *tile_switch*) echo tb_tile_switch ;;
    *output_alloc*) echo tb_tile_output ;;
    *ram_1r1w* | *ram_1rw*) echo tb_klv_fifo_ram ;;
    *lfsr*) echo tb_klv_misc ;;
    *route*) echo routing ;;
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
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$kind" "$old" "$new" \
        "$(test_for "$file")" "$text"
      id=$((id + 1))
      return
    fi
  done
}

{
  echo "# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product."
  echo "# The text column holds the line as drawn; the runner finds it again near its line number."
  printf 'id\tfile\tline\tkind\told\tnew\ttest\ttext\n'
  id=1
  for location in $(draw control ' == | != | && | \|\| |1.b[01]'); do
    emit control "$location" "${control_ops[@]}"
  done
  for location in $(draw data ' \+ | - | & | \| | > | < '); do
    emit data "$location" "${data_ops[@]}"
  done
} > "$table"
echo "draw_mutants: wrote $(grep -c '^M' "$table") rows to $table"
