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
# or no profile has crashed, and then the build stops.
cat > "$dir/training.list" <<'EOF'
uniform_random training_uniform +CYCLE_LIMIT=3000
hotspot_fair training_hotspot +CYCLE_LIMIT=5000
adaptive_random training_adaptive +CYCLE_LIMIT=2000
port_reset_rowbuf training_reset +CYCLE_LIMIT=4000
EOF

LLVM_PROFILE_FILE="$dir/%p.profraw" RUN_TESTS_TALLY=no \
  "$(dirname "$0")/run_tests.sh" "$bin" "$dir/training.list" /dev/null "$dir" "$jobs"

runs=0
while read -r test seed _; do
  runs=$((runs + 1))
  if ! grep -qE "^TEST $test SEED $seed (PASS|FAIL)" "$dir/${test}__${seed}.log"; then
    echo "train_tile: $test $seed ended without a verdict" >&2
    tail -20 "$dir/${test}__${seed}.log" >&2
    exit 1
  fi
done < "$dir/training.list"

mapfile -t profiles < <(find "$dir" -maxdepth 1 -name '*.profraw' -size +0)
if ((${#profiles[@]} != runs)); then
  echo "train_tile: ${#profiles[@]} profiles from $runs runs" >&2
  exit 1
fi

"$profdata" merge -o "$dir/tile.profdata" "${profiles[@]}"
