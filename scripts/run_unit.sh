#!/usr/bin/env bash
# Builds and runs unit testbenches and records each verdict
# Usage: run_unit.sh OUT JOBS [TESTBENCH.sv ...]   (default: every dv/unit/*/tb_*.sv)
set -u
out="$1"
jobs="${2:-2}"
shift 2
mkdir -p "$out"

# Unit testbenches run for a few seconds, so they are built at -O0 and through ccache,
# which the mutant runs then hit for every file their one-line change leaves alone
export CCACHE_DIR="${CCACHE_DIR:-$PWD/build/ccache}"
command -v ccache > /dev/null 2>&1 && export OBJCACHE=ccache

testbenches=("$@")
if [[ ${#testbenches[@]} -eq 0 ]]; then
  mapfile -t testbenches < <(ls dv/unit/*/tb_*.sv)
fi

# Each testbench runs once as it is, and once more per tb_NAME.VARIANT.args file beside it,
# whose contents are added to the Verilator command line
units=()
for tb in "${testbenches[@]}"; do
  units+=("$tb default")
  for args in "${tb%.sv}".*.args; do
    [[ -f "$args" ]] || continue
    variant=${args%.args}
    units+=("$tb ${variant##*.}")
  done
done

run_unit() {
  local tb="$1" variant="$2" out="$3"
  local top
  top=$(basename "$tb" .sv)
  local name="${top}__${variant}"
  local dir="$out/unit_obj/$name"
  local log="$out/unit_${name}.log"
  local sources=(-f rtl/klv_router.f "$tb")
  [[ -f "${tb%.sv}.f" ]] && sources=(-f "${tb%.sv}.f")
  local extra=()
  [[ "$variant" != default ]] && read -r -a extra < "${tb%.sv}.$variant.args"
  local verdict=FAIL
  mkdir -p "$dir"

  # The cycle watchdog is bound into the testbench top, so a hang fails on cycles, not wall time
  echo "bind $top klv_unit_watchdog u_unit_watchdog (.clk(clk));" > "$dir/watchdog_bind.sv"

  # CPU seconds (user and system) of each step, from the time keyword
  local TIMEFORMAT='%U %S'
  local start=$SECONDS rc
  { time verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR \
      --x-assign unique --x-initial unique --top-module "$top" -Mdir "$dir" \
      -CFLAGS "${UNIT_CFLAGS:--O0}" -MAKEFLAGS "OPT_FAST= OPT_SLOW= OPT_GLOBAL=" "${extra[@]}" "${sources[@]}" \
      dv/unit/common/klv_unit_watchdog.sv "$dir/watchdog_bind.sv" > "$log" 2>&1; } 2> "$dir/build.time"
  rc=$?
  local build_cpu run_cpu=0
  build_cpu=$(awk '{ printf "%.1f", $1 + $2 }' "$dir/build.time")
  if [[ $rc -eq 0 ]]; then
    local built=$SECONDS
    local plusargs=(+verilator+rand+reset+2)
    [[ -n "${UNIT_MAX_CYCLES:-}" ]] && plusargs+=("+UNIT_MAX_CYCLES=$UNIT_MAX_CYCLES")
    { time timeout "${UNIT_WALL_LIMIT:-600}" "$dir/V$top" "${plusargs[@]}" >> "$log" 2>&1; } 2> "$dir/run.time"
    rc=$?
    run_cpu=$(awk '{ printf "%.1f", $1 + $2 }' "$dir/run.time")
    if [[ $rc -eq 124 ]]; then
      echo "wall-clock time-out after ${UNIT_WALL_LIMIT:-600} s" >> "$log"
    elif [[ $rc -eq 0 ]] && grep -q "PASS" "$log" && ! grep -q "FAIL" "$log"; then
      verdict=PASS
    fi
    echo "build $((built - start)) s (cpu $build_cpu s), run $((SECONDS - built)) s (cpu $run_cpu s)" >> "$log"
  else
    echo "build failed" >> "$log"
  fi
  local cpu
  cpu=$(awk -v b="$build_cpu" -v r="$run_cpu" 'BEGIN { printf "%.0f", b + r }')
  echo "unit_$top $variant $verdict $((SECONDS - start)) s cpu $cpu s" > "$out/unit_${name}.result"
}
export -f run_unit

printf '%s\n' "${units[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_unit "$1" "$2" "$0"' "$out"
