#!/usr/bin/env bash
# Builds and runs every unit testbench under dv/unit and records each verdict
set -u
out="$1"
jobs="${2:-2}"
mkdir -p "$out"

run_unit() {
  local tb="$1" out="$2"
  local top
  top=$(basename "$tb" .sv)
  local dir="$out/unit_obj/$top"
  local log="$out/unit_${top}__default.log"
  local sources=(-f rtl/klv_router.f "$tb")
  [[ -f "${tb%.sv}.f" ]] && sources=(-f "${tb%.sv}.f")
  local verdict=FAIL
  mkdir -p "$dir"
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --top-module "$top" -Mdir "$dir" \
      "${sources[@]}" > "$log" 2>&1; then
    if timeout 600 "$dir/V$top" +verilator+rand+reset+2 >> "$log" 2>&1 &&
        grep -q "PASS" "$log" && ! grep -q "FAIL" "$log"; then
      verdict=PASS
    fi
  else
    echo "build failed" >> "$log"
  fi
  echo "unit_$top default $verdict" > "$out/unit_${top}__default.result"
}
export -f run_unit

ls dv/unit/*/tb_*.sv | xargs -P "$jobs" -I{} bash -c 'run_unit "$0" "$1"' {} "$out"
