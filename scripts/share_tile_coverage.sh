#!/usr/bin/env bash
# Lets the tile models of the coverage testbench count into one set of coverage counters
# Usage: share_tile_coverage.sh TILE_MODEL_DIR
set -euo pipefail
dir="$1"
header="$dir/Vklv_tile___024root.h"
symbols="$dir/Vklv_tile__Syms.h"
symbols_code="$dir/Vklv_tile__Syms__Slow.cpp"
root_code="$dir/Vklv_tile___024root__Slow.cpp"

fail() {
  echo "share_tile_coverage: $*" >&2
  exit 1
}

# Every tile instance is a model of its own, and each model registers every point of the
# tile with the coverage context again, at 288 bytes a registration and two registrations
# a point. We make the counter arrays static, so that all tile models count into one array,
# and let only the first model register the points. The report adds the counts of a source
# line over its instances anyway, so the figures do not change.
for file in "$header" "$symbols" "$symbols_code" "$root_code"; do
  [[ -f "$file" ]] || fail "missing $file"
done
[[ $(grep -cE '^    uint32_t __Vcoverage\[[0-9]+\]\{\};$' "$header") -eq 1 ]] ||
  fail "the tile's counter array in $header has changed form"
[[ $(grep -cE '^    uint32_t __Vcoverage\[[0-9]+\];$' "$symbols") -eq 1 ]] ||
  fail "the symbol table's counter array in $symbols has changed form"
[[ $(grep -cE '^    TOP\.__Vconfigure\(true\);$' "$symbols_code") -eq 1 ]] ||
  fail "the model set-up in $symbols_code has changed form"

# Skipping the set-up of later models is safe only while it registers coverage and nothing else
body=$(awk '/^void Vklv_tile___024root::__Vconfigure\(bool first\) \{$/ { inside = 1; next }
  inside && /^}$/ { exit }
  inside' "$root_code")
expected=$'    (void)first;  // Prevent unused variable warning\n    Vklv_tile___024root___configure_coverage(this, first);'
[[ "$body" == "$expected" ]] || fail "the tile's set-up in $root_code does more than register coverage"

sed -i -E 's/^    uint32_t (__Vcoverage\[[0-9]+\])\{\};$/    static inline uint32_t \1{};/' "$header"
sed -i -E 's/^    uint32_t (__Vcoverage\[[0-9]+\]);$/    static inline uint32_t \1{};\n    static inline int modelCount{0};/' \
  "$symbols"
sed -i -E 's/^    TOP\.__Vconfigure\(true\);$/    if (modelCount++ == 0) TOP.__Vconfigure(true);/' "$symbols_code"
