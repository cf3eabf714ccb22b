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

# Verilator keeps the old time of a generated file whose text has not changed. In a
# rebuild the top's make would then find the tile's makefile older than its arguments
# file and verilate the tile again, over the wrapper and library rewritten below.
touch "$tile/Vklv_tile.mk"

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

# At the falling edge only rx_credit can change, and only through partner_ready, so the
# falling edge gets a call of its own that hands over clk and partner_ready and returns
# rx_credit alone. The other inputs reach the tile before the next rising edge as before.
# This skips one of the two evaluations and every port copy but one at that edge.
library="$tile/klv_tile.cpp"
credit_declaration=$(grep -m1 -E '^ *, output logic (\[[0-9:]+\] +)?rx_credit$' "$wrapper" | sed 's/^ *, //')
credit_copy=$(grep -m1 -E '^ *VL_SET_SVLV_[A-Z]\([0-9]+, rx_credit, handlep__V->rx_credit\);$' "$library")
if [[ -z "$credit_declaration" || -z "$credit_copy" ]] ||
    ! grep -q '^ *handlep__V->partner_ready = (partner_ready);$' "$library"; then
  echo "verilate_tb: the tile library does not pass rx_credit and partner_ready as expected" >&2
  exit 1
fi
awk -v copy="$credit_copy" '
  /^    \/\/ Evaluates the library module.s final process/ {
    print "    long long klv_tile_protectlib_fall_update("
    print "        void* vhandlep__V, svLogic clk, svLogic partner_ready, svLogicVecVal* rx_credit) {"
    print "        Vklv_tile_container* const handlep__V = static_cast<Vklv_tile_container*>(vhandlep__V);"
    print "        handlep__V->clk = (clk);"
    print "        handlep__V->partner_ready = (partner_ready);"
    print "        handlep__V->eval();"
    print copy
    print "        return handlep__V->m_seqnum++;"
    print "    }"
    print "    "
    placed++
  }
  { print }
  END { if (placed != 1) exit 1 }
' "$library" > "$library.new" || {
  echo "verilate_tb: $library does not have the expected form" >&2
  rm -f "$library.new"
  exit 1
}
mv "$library.new" "$library"

awk -v credit="$credit_declaration" -v quote="'" '
  /^    \/\/ Need to convince some simulators/ {
    print "    import \"DPI-C\" function longint klv_tile_protectlib_fall_update("
    print "        chandle handle__V, input logic clk, input logic partner_ready, " credit
    print "    );"
    print "    logic clk_last__V;"
    print "    logic rst_n_last__V;"
    print "    "
    declared++
  }
  /^    always @\(clk or rst_n\) begin$/ {
    print
    print "        if (!clk && clk_last__V && rst_n == rst_n_last__V) begin"
    print "            void" quote "(klv_tile_protectlib_fall_update(handle__V, clk, partner_ready, rx_credit_combo__V));"
    print "            rx_credit_seq__V <= rx_credit_combo__V;"
    print "        end else begin"
    state = "edge"
    next
  }
  state == "edge" && /^    end$/ {
    print "        end"
    print "        clk_last__V = clk;"
    print "        rst_n_last__V = rst_n;"
    print
    state = ""
    wrapped++
    next
  }
  state == "edge" { print "    " $0; next }
  { print }
  END { if (declared != 1 || wrapped != 1) exit 1 }
' "$wrapper" > "$wrapper.new" || {
  echo "verilate_tb: $wrapper does not have the expected form for the falling edge" >&2
  rm -f "$wrapper.new"
  exit 1
}
mv "$wrapper.new" "$wrapper"

# Top, with the rewritten wrapper
make -C "$mdir" -f "V${top}_hier.mk" "V${top}.mk"
