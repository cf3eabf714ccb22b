#!/usr/bin/env bash
# Draws the one-line RTL faults of the mutant table with shuf
# Usage: draw_mutants.sh                                  first draw, 15 control and 15 data rows
#        draw_mutants.sh add NAME CONTROL DATA [SKIP [ONLY]]
#                                                         later draw, appended to the table;
#                                                         files matching SKIP are left out and,
#                                                         with ONLY, only files matching it drawn
set -euo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
mode="${1:-first}"
if [[ "$mode" == add ]]; then
  if [[ $# -lt 4 || ! -s "$table" ]]; then
    echo "draw_mutants: usage: draw_mutants.sh add NAME CONTROL DATA [SKIP [ONLY]], with a table to add to" >&2
    exit 1
  fi
  draw_name="$2"
  count_control="$3"
  count_data="$4"
  skip="${5:-}"
  only="${6:-}"
  if grep -q "^# Draw $draw_name:" "$table"; then
    echo "draw_mutants: draw $draw_name is already in $table" >&2
    exit 1
  fi
else
  draw_name=""
  count_control=15
  count_data=15
  skip=""
  only=""
  if [[ -e "$table" ]]; then
    echo "draw_mutants: $table exists; later draws only add rows (draw_mutants.sh add ...)" >&2
    exit 1
  fi
fi

# Operators in the order they are tried on a drawn line, old@new
control_ops=(' == @ != ' ' != @ == ' ' && @ || ' ' || @ && ' "1'b1@1'b0" "1'b0@1'b1")
data_ops=(' + @ - ' ' - @ + ' ' & @ | ' ' | @ & ' ' > @ >= ' ' < @ <= ')

units=$(ls rtl/klv_*.sv | grep -vE 'klv_pkg|_checker|klv_router\.sv|klv_tile\.sv')
if [[ -n "$skip" ]]; then
  units=$(grep -vE "$skip" <<< "$units")
fi
if [[ -n "$only" ]]; then
  units=$(grep -E "$only" <<< "$units")
fi

# A line already in the table, by file and text, is not drawn again
taken=$(mktemp)
trap 'rm -f "$taken"' EXIT
if [[ -s "$table" ]]; then
  awk -F'\t' '/^M/ { print $2 "\t" $8 }' "$table" > "$taken"
fi

candidates() {
  local pattern="$1"
  for file in $units; do
    awk -v f="$file" -v pat="$pattern" -v taken="$taken" '
      BEGIN { while ((getline row < taken) > 0) used[row] = 1 }
      /^\s*\/\// { next }
      /rst_n|assert|\$|^\s*(input|output|logic|localparam|parameter|typedef|import)\b/ { next }
      (f "\t" $0) in used { next }
      $0 ~ pat { print f ":" NR }' "$file"
  done
}

seed_stream() { yes "kelvin-rtr mutant draw ${draw_name:+$draw_name }$1"; }

draw() {
  local kind="$1" count="$2" pattern="$3"
  ((count > 0)) || return 0
  candidates "$pattern" | shuf -n "$count" --random-source=<(seed_stream "$kind")
}

# A row's catching test is its unit testbench where the file has one, else a top-level test
test_for() {
  case "$1" in
    *input_buffer*) echo tb_input_buffer ;;
    *rowbus_arbiter*) echo tb_ibuf_rowbus ;;
    *input_busy*) echo tb_input_busy ;;
    *input_front*) echo tb_klv_input_front ;;
    *input_port* | *adaptive_unit*) echo tb_klv_adaptive_port ;;
    *vc_buffer*) echo tb_vc_buffer ;;
    *subswitch_alloc* | *tile_switch* | *crossbar*) echo tb_tile_switch ;;
    *output_alloc* | *tile_output* | *output_port* | *share_deficits*) echo tb_tile_output ;;
    *escalation_check* | *age_clock*) echo tb_klv_escalation ;;
    *ram_1r1w* | *ram_1rw* | *klv_fifo*) echo tb_klv_fifo_ram ;;
    *lfsr* | *popcount* | *reset_sync*) echo tb_klv_misc ;;
    *dwrr_arbiter* | *deficit_counters*) echo tb_klv_dwrr ;;
    *rr_arbiter* | *prio_arbiter* | *wait_counter*) echo tb_klv_arbiters ;;
    *congestion_est* | *ugal_decide*) echo tb_klv_adaptive ;;
    *fault_ctrl*) echo tb_klv_fault_ctrl ;;
    *counter_bank* | *tile_config* | *regs*) echo tb_klv_regs ;;
    *route*) echo routing ;;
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

rows() {
  for location in $(draw control "$count_control" ' == | != | && | \|\| |1.b[01]'); do
    emit control "$location" "${control_ops[@]}"
  done
  for location in $(draw data "$count_data" ' \+ | - | & | \| | > | < '); do
    emit data "$location" "${data_ops[@]}"
  done
}

if [[ "$mode" == add ]]; then
  id=$(($(grep '^M' "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed 's/^0*//') + 1))
  before=$(grep -c '^M' "$table")
  {
    echo "# Draw $draw_name: $count_control control and $count_data data rows${skip:+, files matching $skip left out}${only:+, only files matching $only}"
    rows
  } >> "$table"
  echo "draw_mutants: added $(($(grep -c '^M' "$table") - before)) rows to $table"
  exit 0
fi

{
  echo "# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product."
  echo "# The text column holds the line as drawn; the runner finds it again near its line number."
  printf 'id\tfile\tline\tkind\told\tnew\ttest\ttext\n'
  id=1
  rows
} > "$table"
echo "draw_mutants: wrote $(grep -c '^M' "$table") rows to $table"
