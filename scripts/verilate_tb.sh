#!/usr/bin/env bash
# Verilates the top-level testbench with klv_tile as a hierarchical block
# Usage: verilate_tb.sh MDIR TOP VERILATOR_ARGUMENTS...
set -euo pipefail
mdir="$1"
top="$2"
shift 2
tile="$mdir/Vklv_tile"

# Plan only. Verilator writes the hierarchical makefile and each block's arguments, and the
# dry run skips the verilations that makefile would start.
MAKEFLAGS=-n "${VERILATOR:-verilator}" "$@" -Mdir "$mdir"

# Tile library without the testbench. Every tile instance is a model of its own, so each
# would hold its own copy of the scoreboard's packet tables (about 40 MB a tile). Only the
# testbench files that bind into units of the tile stay. A file bound into the router or
# the testbench top is left out too, because its package imports would bring the tables
# back (the age probe took a simulation to 2.4 GB).
args="$mdir/Vklv_tile__hierMkArgs.f"
while IFS= read -r line; do
  if [[ "$line" == dv/tb/*.sv ]] &&
      ! grep -oP '^bind\s+\K\w+' "$line" | grep -qvxE "klv_router|$top"; then
    continue
  fi
  printf '%s\n' "$line"
done < "$args" > "$args.new"

# The testbench top sets the time precision of the whole model, and the tile keeps it
top_file=$(grep -m1 "/${top}\.sv$" "$args" || true)
if [[ -n "$top_file" ]]; then
  unit=$(grep -m1 -oP '^\s*timeunit\s+\K[0-9]+[munpf]?s' "$top_file" || true)
  precision=$(grep -m1 -oP '^\s*timeprecision\s+\K[0-9]+[munpf]?s' "$top_file" || true)
  if [[ -n "$unit" && -n "$precision" ]]; then
    echo "--timescale $unit/$precision" >> "$args.new"
  fi
fi
mv "$args.new" "$args"
make -C "$mdir" -f "V${top}_hier.mk" Vklv_tile/klv_tile.sv

# The generated wrapper evaluates the tile again on every change of any input. Tile
# outputs feed other tiles' inputs through the top, so all 64 tiles are iterated to a
# fixed point several times per clock edge. Every tile output but rx_credit comes from a
# flop, and rx_credit (a flop gated by partner_ready) is read only by the link partner on
# the rising edge. We therefore hand the inputs to the tile at each edge of clk or rst_n,
# just before the edge is evaluated, and always take the outputs of that evaluation. The
# falling edge of clk refreshes rx_credit before the next rising edge.
wrapper="$tile/klv_tile.sv"

# Tile outputs computed from tile inputs alone, found in the input-change code
mapfile -t sources < <(ls "$tile"/Vklv_tile___024root__[0-9]*.cpp | grep -v Slow)
combinational=$(awk '/^(void|bool) / { inside = ($0 ~ /___ico_/) } inside' "${sources[@]}" |
  grep -oE 'vlSelfRef\.[a-z_]+(\[[^]]*\])* = |\(vlSelfRef\.[a-z_]+,' |
  grep -oE '[a-z_]+' | grep -vx vlSelfRef | sort -u)
outputs=$(awk '/^module klv_tile/,/^\);/' "$wrapper" |
  grep -oE 'output .* [a-z_]+$|^\s*\}\s*(\[[0-9:]+\] )?[a-z_]+$' | awk '{ print $NF }')
found_credit=0
for name in $combinational; do
  grep -qx "$name" <<< "$outputs" || continue
  if [[ "$name" == rx_credit ]]; then
    found_credit=1
  else
    echo "verilate_tb: tile output $name depends on a tile input without a flop" >&2
    exit 1
  fi
done
if [[ $found_credit -eq 0 ]]; then
  echo "verilate_tb: the input-change code of the tile was not found or has changed form" >&2
  exit 1
fi

# The combinational update moves into the edge block, in place of the empty call that only
# orders it, and the output select keeps the edge results
awk '
  /^ *\/\/ Combinatorially evaluate changes to inputs/ { state = "comment"; next }
  state == "comment" && /^ *always_comb begin/ { state = "combo"; next }
  state == "combo" && /^    end$/ { state = ""; moved++; next }
  state == "combo" { combo = combo $0 "\n"; next }
  /^        klv_tile_protectlib_combo_ignore\(/ { state = "ignore"; next }
  state == "ignore" && /^        \);/ { state = ""; printf "%s", combo; placed++; next }
  state == "ignore" { next }
  /if \(last_seq_seqnum__V > last_combo_seqnum__V\) begin/ {
    sub(/last_seq_seqnum__V > last_combo_seqnum__V/, "1'"'"'b1"); selected++
  }
  { print }
  END { if (moved != 1 || placed != 1 || selected != 1) exit 1 }
' "$wrapper" > "$wrapper.new" || {
  echo "verilate_tb: $wrapper does not have the expected form" >&2
  rm -f "$wrapper.new"
  exit 1
}
mv "$wrapper.new" "$wrapper"

# Top, with the rewritten wrapper
make -C "$mdir" -f "V${top}_hier.mk" "V${top}.mk"
