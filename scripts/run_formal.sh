#!/usr/bin/env bash
# Runs every task of every SymbiYosys file under formal/, or under FORMAL_SET
# Usage: run_formal.sh OUT JOBS [TALLY_DIR]
set -u
export FORMAL_SET="${FORMAL_SET:-formal}"
out="$(realpath -m "${1:-build/formal}")"
jobs="${2:-3}"
tally="${3:-}"
limit="${FORMAL_TIMEOUT:-600}"
mkdir -p "$out"

run_task() {
  local name="$1" task="$2" out="$3" limit="$4"
  local verdict elapsed cpu
  (cd "$FORMAL_SET" && timeout "$limit" sby -f "$name.sby" "$task" -d "$out/${name}_$task") \
    > "$out/${name}_$task.log" 2>&1
  verdict=$(grep -o 'DONE ([A-Z]*' "$out/${name}_$task.log" | tail -1 | cut -d'(' -f2)
  elapsed=$(grep -o 'Elapsed clock time.*' "$out/${name}_$task.log" | tail -1 | sed 's/.*(\([0-9]*\))/\1/')
  cpu=$(grep -o 'Elapsed process time.*' "$out/${name}_$task.log" | tail -1 | sed 's/.*(\([0-9]*\))/\1/')
  echo "$name $task ${verdict:-TIMEOUT} ${elapsed:-$limit}s ${cpu:-0}s" > "$out/${name}_$task.result"
}
export -f run_task

# Each task leaves a line for the closing tally; only a proved or fully covered task passes
tally_line() {
  local name="$1" task="$2" verdict="$3" elapsed="$4" cpu="${5:-0s}"
  [[ -n "$tally" ]] || return 0
  local status=FAIL
  [[ "$verdict" == PASS ]] && status=PASS
  echo "formal_$name $task $status ${elapsed%s} s $verdict, ${cpu%s} s CPU" > "$tally/formal_${name}__$task.result"
  [[ -f "$out/${name}_$task.log" ]] && cp "$out/${name}_$task.log" "$tally/formal_${name}__$task.log"
  return 0
}

# Task names from the [tasks] section of a file
sby_tasks() {
  awk '/^\[tasks\]/ { inside = 1; next } /^\[/ { inside = 0 } inside && NF { print $1 }' "$1"
}

[[ -n "$tally" ]] && mkdir -p "$tally" && rm -f "$tally"/formal_klv_*
if ! command -v sby > /dev/null; then
  echo "formal: sby not found"
  for sby in "$FORMAL_SET"/*.sby; do
    for task in $(sby_tasks "$sby"); do
      tally_line "$(basename "$sby" .sby)" "$task" NOTOOL 0
    done
  done
  exit 1
fi
rm -f "$out"/*.result
for sby in "$FORMAL_SET"/*.sby; do
  for task in $(sby_tasks "$sby"); do
    echo "$(basename "$sby" .sby) $task"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_task "$2" "$3" "$0" "$1"' "$out" "$limit"

status=0
for sby in "$FORMAL_SET"/*.sby; do
  for task in $(sby_tasks "$sby"); do
    result="$out/$(basename "$sby" .sby)_$task.result"
    if [[ ! -f "$result" ]]; then
      echo "$(basename "$sby" .sby) $task NORESULT"
      tally_line "$(basename "$sby" .sby)" "$task" NORESULT 0
      status=1
      continue
    fi
    cat "$result"
    read -r _ _ verdict elapsed cpu < "$result"
    tally_line "$(basename "$sby" .sby)" "$task" "$verdict" "$elapsed" "$cpu"
    grep -q " PASS " "$result" || status=1
  done
done
exit $status
