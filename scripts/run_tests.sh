#!/usr/bin/env bash
# Runs every line of a regression list in parallel and prints the closing tally
# Usage: run_tests.sh BIN LIST KNOWN OUT [JOBS]
# RUN_TESTS_TALLY=no runs the list without the tally, and RUN_TESTS_TALLY=only prints the
# tally of what OUT holds without running anything, so that results that finish later can
# join one closing tally
set -u
bin="$1"
list="$2"
known="$3"
out="$4"
jobs="${5:-2}"
tally="${RUN_TESTS_TALLY:-yes}"

if [[ "$tally" != only ]]; then
  if [[ ! -x "$bin" ]]; then
    echo "run_tests: no testbench binary at $bin" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
  if [[ ! -s "$list" ]]; then
    echo "run_tests: empty or missing list $list" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi

  mkdir -p "$out"

  # A 64-port simulation peaks at about 70 MB, and about 0.9 GB with coverage points; the
  # parallel runs are still capped by free memory, at 256 MB or 1 GB a run
  run_mb=256
  grep -qs '^VM_COVERAGE = 1' "$(dirname "$bin")"/*_classes.mk && run_mb=1024
  available_kb=$(awk '/MemAvailable/ {print $2}' /proc/meminfo)
  memory_jobs=$(( available_kb / (run_mb * 1024) ))
  (( memory_jobs < 1 )) && memory_jobs=1
  (( jobs > memory_jobs )) && jobs=$memory_jobs

  # A shared machine can cap the runs further
  if [[ -n "${KLV_SIM_JOBS:-}" ]] && (( jobs > KLV_SIM_JOBS )); then
    jobs=$KLV_SIM_JOBS
  fi
  echo "run_tests: $jobs parallel runs"

  run_one() {
    local bin="$1" out="$2" test="$3" seed="$4" limit="$5"
    shift 5
    local log="$out/${test}__${seed}.log"
    local start=$SECONDS
    local TIMEFORMAT='%U %S'
    # A coverage build writes its points beside the log, and any other build ignores the file
    { time timeout "$limit" stdbuf -oL "$bin" "+TEST=$test" "+SEED=$seed" "$@" +verilator+rand+reset+2 \
        "+verilator+seed+$(printf '%s' "$seed" | cksum | cut -d' ' -f1 | cut -c1-9)" \
        "+verilator+coverage+file+$out/${test}__${seed}.dat" > "$log" 2>&1; } 2> "$out/${test}__${seed}.time"
    local rc=$?
    local cpu
    cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$out/${test}__${seed}.time")
    local verdict=FAIL
    if [[ $rc -eq 0 ]] && grep -q "^TEST $test SEED $seed PASS" "$log"; then
      verdict=PASS
    elif [[ $rc -eq 124 ]]; then
      echo "wall-clock time-out after $limit s" >> "$log"
    fi
    echo "$test $seed $verdict $((SECONDS - start)) s cpu $cpu s" > "$out/${test}__${seed}.result"
    grep -h "^FIGURE" "$log" | sed "s/^/$test $seed /" >> "$out/${test}__${seed}.result"
  }
  export -f run_one

  # A list line is: test seed [wall-clock limit in s] [~expected run time in s] [plusargs].
  # The longest runs start first, so the last to finish is not a long one started late.
  # A line without a run time counts as a minute.
  grep -v '^\s*#' "$list" |
    awk 'NF >= 2 {
      limit = 900; expected = 60; extra = ""
      for (i = 3; i <= NF; i++) {
        if ($i ~ /^\+/) extra = extra " " $i
        else if ($i ~ /^~[0-9]+$/) expected = substr($i, 2)
        else if ($i ~ /^[0-9]+$/) limit = $i
        else { print "run_tests: cannot read list line: " $0 > "/dev/stderr"; bad = 1 }
      }
      print expected, NR, $1, $2, limit extra
    }
    END { exit bad }' > "$out/order.txt" || { echo "0 passed, 1 failed"; exit 1; }
  sort -k1,1nr -k2,2n "$out/order.txt" | cut -d' ' -f3- |
    xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$bin" "$out"
fi
[[ "$tally" == no ]] && exit 0

passed=0
failed=0
known_failed=0
left=0
for result in "$out"/*.result; do
  read -r test seed verdict wall _ < <(head -1 "$result")
  [[ "$wall" =~ ^[0-9]+$ ]] || wall=""
  if [[ "$verdict" == LEFT || "$verdict" == EQUIVALENT || "$verdict" == WAIVED ]]; then
    left=$((left + 1))
    echo "$verdict  $(head -1 "$result")"
    continue
  fi
  is_known=0
  # A known-failures line names a test, or a test and one of its seeds
  if [[ -f "$known" ]] &&
      awk -v t="$test" -v s="$seed" '$1 == t && (NF == 1 || $2 == s) {found = 1} END {exit !found}' "$known"; then
    is_known=1
  fi
  log="${result%.result}.log"
  if [[ "$verdict" == PASS ]]; then
    passed=$((passed + 1))
    echo "PASS  $test $seed${wall:+ ($wall s)}"
    [[ $is_known -eq 1 ]] && echo "      (listed as a known failure but passed)"
  elif [[ $is_known -eq 1 ]]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $test $seed${wall:+ ($wall s)} (known issue, see README)"
    grep -m3 -E "FAIL|Error|Assertion|time-out" "$log" | sed 's/^/      /'
  else
    failed=$((failed + 1))
    echo "FAIL  $test $seed${wall:+ ($wall s)}"
    grep -m5 -E "FAIL|Error|Assertion|time-out" "$log" | sed 's/^/      /'
  fi
done

echo
echo "Figures:"
cat "$out"/*.result 2>/dev/null | grep "FIGURE" | sed 's/^/  /'
echo
echo "Known failures run: $known_failed"
echo "Mutants left, equivalent or waived: $left"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
