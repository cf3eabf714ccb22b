#!/usr/bin/env bash
# Training runs for the profile-guided build of the tile library
# Usage: train_tile.sh TESTBENCH PROFILE_DIR JOBS
set -euo pipefail
bin="$1"
dir="$2"
jobs="${3:-1}"
profdata="${LLVM_PROFDATA:-llvm-profdata-19}"
rm -rf "$dir"
mkdir -p "$dir"

# Each line is a test, a seed and a cycle limit. The limits keep the runs short, so most
# end with the watchdog's error, which is fine here. A run that leaves no verdict line
# has crashed, and then the build stops.
train_one() {
  local bin="$1" dir="$2" test="$3" seed="$4" limit="$5"
  local log="$dir/${test}__${seed}.log"
  LLVM_PROFILE_FILE="$dir/${test}__${seed}.profraw" "$bin" "+TEST=$test" "+SEED=$seed" "+CYCLE_LIMIT=$limit" \
    +verilator+rand+reset+2 "+verilator+seed+$(printf '%s' "$seed" | cksum | cut -d' ' -f1 | cut -c1-9)" \
    > "$log" 2>&1 || true
  if ! grep -qE "^TEST $test SEED $seed (PASS|FAIL)" "$log" || [[ ! -s "$dir/${test}__${seed}.profraw" ]]; then
    echo "train_tile: $test $seed ended without a verdict or a profile" >&2
    tail -20 "$log" >&2
    return 1
  fi
}
export -f train_one

xargs -P "$jobs" -L 1 bash -c 'train_one "$0" "$@"' "$bin" "$dir" <<'EOF'
uniform_random training_uniform 3000
hotspot_fair training_hotspot 5000
adaptive_random training_adaptive 2000
port_reset_rowbuf training_reset 4000
EOF

"$profdata" merge -o "$dir/tile.profdata" "$dir"/*.profraw
