#!/usr/bin/env bash
# Applies each row of the mutant table to a copy of the tree and runs its catching test
# Usage: run_mutants.sh unit|top RESULTS_DIR
set -uo pipefail
cd "$(dirname "$0")/.."

scope="${1:-unit}"
out="${2:-build/mutants/results}"
table=dv/mutants/mutants.tsv
export waivers=dv/mutants/waivers.tsv
work="${MUTANT_WORK:-build/mutants}"
jobs="${JOBS:-2}"
export MUTANT_WINDOW=200

mkdir -p "$work" "$out"
if [[ ! -s "$table" ]]; then
  echo "run_mutants: no table at $table" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

# Mutant builds differ from the clean build in one line, so most objects come from the cache
export CCACHE_DIR="${CCACHE_DIR:-$PWD/build/ccache}"
command -v ccache > /dev/null 2>&1 && export OBJCACHE=ccache

# MUTANT_ROWS, an extended regular expression of row ids, runs those rows alone
rows() {
  grep '^M' "$table" | while IFS=$'\t' read -r id file line kind old new test text; do
    [[ "$id" =~ ^(${MUTANT_ROWS:-.*})$ ]] || continue
    if [[ "$scope" == unit && "$test" == tb_* ]] || [[ "$scope" == top && "$test" != tb_* ]]; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" "$text"
    fi
  done
}

# Clean unit runs first: every catching testbench must pass unmutated, and its cycle
# count sets the watchdog limit of the mutant runs. The top-level tests pass unmutated
# in the regression.
if [[ "$scope" == unit ]]; then
  mapfile -t names < <(rows | cut -f6 | sort -u)
  clean="${MUTANT_CLEAN:-}"
  for name in "${names[@]}"; do
    [[ -n "$clean" && -f "$clean/unit_${name}__default.result" ]] || clean=""
  done
  if [[ -z "$clean" ]]; then
    clean="$work/clean"
    rm -rf "$clean"
    mapfile -t benches < <(for name in "${names[@]}"; do ls dv/unit/*/"$name".sv; done)
    scripts/run_unit.sh "$clean" "$jobs" "${benches[@]}"
  fi
  for name in "${names[@]}"; do
    if awk 'FNR == 1 && $3 != "PASS" { bad = 1 } END { exit !bad }' "$clean/unit_${name}"__*.result; then
      echo "run_mutants: $name fails without a mutant, so its rows cannot run" >&2
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
  # Each testbench's own clean cycle count sets its watchdog, so that a mutant that hangs a
  # short testbench stops on cycles long before the wall clock
  for name in "${names[@]}"; do
    cycles=$(grep -h "^UNIT_CYCLES" "$clean/unit_${name}"__*.log | awk '$2 > max { max = $2 } END { print max + 0 }')
    if ((cycles == 0)); then
      echo "run_mutants: $name printed no cycle count in its clean run" >&2
      echo "0 passed, 1 failed"
      exit 1
    fi
    printf '%s %s\n' "$name" $((3 * cycles + 10000))
  done > "$work/cycle_limits"
  export MUTANT_CYCLE_LIMITS="$work/cycle_limits"
  # Mutant runs are niced beside the regression in CI, where they get about a tenth of a
  # core, and a mutant that hangs runs up to its cycle cap
  export UNIT_WALL_LIMIT=900
fi

# The gold script of an eqy check, run on TREE through a link named gold, written to
# OUT.il as a netlist that two trees can be compared by. Source positions are dropped,
# internal names are taken from the named wires they drive, and the module-level
# connections are sorted, because their order carries no meaning. Equal files mean the
# same netlist, so the mutant is equivalent as slang elaborates it.
elaborate() {
  local check="$1" tree="$2" out="$3"
  local dir="$out.work"
  rm -rf "$dir"
  mkdir -p "$dir"
  ln -sfn "$tree" "$dir/gold"
  {
    awk '/^\[gold\]/ { on = 1; next } /^\[/ { on = 0 } on && NF' "$check"
    printf '%s\n' "opt_clean -purge" "setattr -unset src" "setattr -mod -unset src" "autoname" "sort" \
      "write_rtlil netlist.il"
  } > "$dir/netlist.ys"
  (cd "$dir" && yosys -q -l netlist.log netlist.ys) > /dev/null 2>&1 || return 1
  gawk '
    /^#/ { next }
    /^module / { delete joins; count = 0 }
    /^  connect / { joins[++count] = $0; next }
    /^end$/ && count { n = asort(joins); for (i = 1; i <= n; i++) print joins[i]; count = 0 }
    { print }' "$dir/netlist.il" > "$out.il"
}
export -f elaborate

# Runs a command in a session of its own and stops it once the CPU time of the session,
# reaped children included, passes LIMIT seconds; it then writes the seconds it saw to
# USED_FILE and returns 152. A wall-clock limit alone gives a proof whatever the machine
# has spare, from a tenth of a core beside the CI regression to whole cores on an idle
# machine. The processes stopped here are never reaped by this shell, so their time is
# missing from times and the caller takes it from USED_FILE.
cpu_limited() {
  local limit="$1" used_file="$2"
  shift 2
  setsid "$@" &
  local pid=$! ticks used
  ticks=$(getconf CLK_TCK)
  while kill -0 "$pid" 2> /dev/null; do
    sleep 2
    used=$(cat /proc/[0-9]*/stat 2> /dev/null | awk -v session="$pid" '
      { sub(/^.*\) /, ""); if ($4 == session) total += $12 + $13 + $14 + $15 }
      END { printf "%d", total }')
    if ((used > limit * ticks)); then
      kill -TERM "$pid" 2> /dev/null
      sleep 5
      cat /proc/[0-9]*/stat 2> /dev/null |
        awk -v session="$pid" '{ pid = $1; sub(/^.*\) /, ""); if ($4 == session) print pid }' |
        xargs -r kill -KILL 2> /dev/null
      wait "$pid"
      echo $((used / ticks)) > "$used_file"
      return 152
    fi
  done
  wait "$pid"
}
export -f cpu_limited

# User and system seconds of finished children from the second line of times
children_cpu() {
  tail -1 "$1" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
    printf "%.0f", total }'
}
export -f children_cpu

run_row() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6" text="$7"
  local work="$8" out="$9"
  local copy="$work/$id"
  local verdict detail
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv scripts syn Makefile "$copy/"

  # The drawn line, found again by its text nearest to its old number
  local found
  found=$(WANT="$text" awk -v near="$line" -v window="$MUTANT_WINDOW" '
    $0 == ENVIRON["WANT"] {
      distance = (NR > near) ? NR - near : near - NR
      if (distance <= window && (best == "" || distance < best_distance)) {
        best = NR
        best_distance = distance
      }
    }
    END { if (best != "") print best }' "$copy/$file")

  # A drawn line that moved out of the window is still in the design, so the row fails
  # until its line number is brought up to date, rather than leaving the table unseen
  local elsewhere
  elsewhere=$(WANT="$text" awk '$0 == ENVIRON["WANT"] { printf "%s%d", sep, NR; sep = "," }' "$copy/$file")
  if [[ -z "$found" && -n "$elsewhere" ]]; then
    verdict=line-moved
    detail="$file reads as drawn at line $elsewhere only, over $MUTANT_WINDOW lines from $line"
  elif [[ -z "$found" ]]; then
    verdict=line-gone
    detail="no line of $file reads as drawn"
  else
    local before after
    before=$(sed -n "${found}p" "$copy/$file")
    after=${before/"$old"/"$new"}
    awk -v n="$found" -v text="$after" 'NR == n { print text; next } { print }' \
      "$copy/$file" > "$copy/$file.new"
    mv "$copy/$file.new" "$copy/$file"
    detail="$file:$found"

    if [[ "$test" == tb_* ]]; then
      local bench limit
      bench=$(ls dv/unit/*/"$test".sv)
      limit=$(awk -v name="$test" '$1 == name { print $2 }' "$MUTANT_CYCLE_LIMITS")
      (cd "$copy" && UNIT_MAX_CYCLES="$limit" scripts/run_unit.sh build/unit 1 "$bench") > /dev/null 2>&1
      # Each build variant of the testbench gives its own outcome; one kill is enough
      local log outcomes=""
      for log in "$copy"/build/unit/unit_*.log; do
        if grep -q "build failed" "$log"; then
          outcomes+=" build-error"
        elif grep -qE "FAIL|Assertion failed|%Fatal|Verilog \\\$stop" "$log"; then
          outcomes+=" killed"
        elif grep -q "wall-clock time-out" "$log"; then
          outcomes+=" time-out"
        elif grep -q "PASS" "$log"; then
          outcomes+=" survived"
        else
          outcomes+=" no-verdict"
        fi
      done
      verdict=no-verdict
      for outcome in killed build-error time-out no-verdict survived; do
        if [[ "$outcomes" == *" $outcome"* ]]; then
          verdict=$outcome
          break
        fi
      done
    else
      # BUILD is named so that a BUILD given to the calling make does not reach the copy
      if ! make -s -C "$copy" tb BUILD=build JOBS="$MUTANT_BUILD_JOBS" > "$copy/build.log" 2>&1; then
        verdict=build-error
      else
        echo "$test mutant_$id" > "$copy/list"
        (cd "$copy" && scripts/run_tests.sh build/tb/Vklv_tb_top list /dev/null build/tests 1) \
          > "$copy/test.log" 2>&1
        # A failing check or the cycle watchdog kills; a crash or a run cut by the wall
        # clock gives no verdict
        if grep -q "^$test mutant_$id PASS " "$copy"/build/tests/*.result; then
          verdict=survived
        elif grep -q "wall-clock time-out" "$copy"/build/tests/*.log; then
          verdict=time-out
        elif grep -qE "^TEST $test SEED mutant_$id FAIL|Assertion failed" \
            "$copy"/build/tests/*.log; then
          verdict=killed
        else
          verdict=no-verdict
        fi
      fi
    fi
  fi

  # A survivor in a unit with an equivalence check is proved equivalent or stays a
  # survivor; a proof that fails or runs out of time proves nothing. A waived row is not
  # checked again, because its proof did not finish in any limit CI can give it. The
  # netlists are compared first, and eqy runs only where they differ.
  local check
  check="dv/mutants/$(basename "$file" .sv).eqy"
  if [[ "$verdict" == survived && -f "$check" ]] &&
      ! awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers" 2> /dev/null; then
    local root proof clean_netlist
    root=$PWD
    proof="$copy/equivalence"
    mkdir -p "$proof"
    clean_netlist="$work/netlists/$(basename "$check" .eqy).il"
    mkdir -p "$work/netlists"
    flock "$clean_netlist.lock" bash -c '[[ -s "$2" ]] || elaborate "$1" "$3" "$(dirname "$2")/$(basename "$2" .il)" > /dev/null && [[ -s "$2" ]]' \
      _ "$root/$check" "$clean_netlist" "$root"
    if [[ -s "$clean_netlist" ]] && elaborate "$root/$check" "$(cd "$copy" && pwd)" "$proof/netlist" &&
        cmp -s "$clean_netlist" "$proof/netlist.il"; then
      verdict=equivalent
      detail="$detail, same netlist as the clean tree by the gold script of $check"
    else
      ln -sfn "$root" "$proof/gold"
      ln -sfn "$(cd "$copy" && pwd)" "$proof/gate"
      times > "$proof/before.times"
      (cd "$proof" && cpu_limited "${MUTANT_EQY_CPU:-60}" eqy.cpu \
          timeout "${MUTANT_EQY_LIMIT:-1800}" eqy -f -j 1 -d run "$root/$check") > "$copy/eqy.log" 2>&1
      local status=$?
      if grep -q "Successfully proved designs equivalent" "$proof/run/logfile.txt" 2> /dev/null; then
        verdict=equivalent
        detail="$detail, eqy $check"
      elif ((status == 152)); then
        detail="$detail, not proved by eqy $check within ${MUTANT_EQY_CPU:-60} s of CPU"
      else
        detail="$detail, not proved by eqy $check"
      fi
    fi
  fi

  # CPU time of the copy, build and run, from this shell's finished children, and for
  # an eqy run stopped at its budget, the time up to eqy plus what the budget saw
  local cpu
  times > "$work/$id.times"
  cpu=$(children_cpu "$work/$id.times")
  if [[ -s "$copy/equivalence/eqy.cpu" ]]; then
    cpu=$(($(children_cpu "$copy/equivalence/before.times") + $(cat "$copy/equivalence/eqy.cpu")))
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$verdict" "$test" "$detail" "$cpu" > "$work/$id.verdict"
}
export -f run_row

# A full-size build takes several GB, so top rows build one at a time with every job;
# all but the changed objects come from the cache of the clean build
rows_at_once=$jobs
[[ "$scope" == top ]] && rows_at_once=1
export MUTANT_BUILD_JOBS=$jobs

rm -f "$work"/M*.verdict
rows | while IFS=$'\t' read -r id file line old new test text; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" \
    "$text" "$work" "$out"
done | xargs -0 -n 9 -P "$rows_at_once" bash -c 'run_row "$@"' _

# Verdicts: killed and proved equivalent pass; a survivor passes only when waived in the
# waiver table; a row whose line is gone or that does not build has left the table
cat "$work"/M*.verdict > "$work/results.tsv" 2> /dev/null
passed=0
failed=0
left=0
known=0
while IFS=$'\t' read -r id verdict test detail cpu; do
  waiver=""
  waiver_status=""
  if [[ -f "$waivers" ]]; then
    waiver=$(awk -F'\t' -v id="$id" '$1 == id { print $2 ": " $3 }' "$waivers")
    waiver_status=$(awk -F'\t' -v id="$id" '$1 == id { print toupper($2) }' "$waivers")
  fi
  case "$verdict" in
    killed | equivalent) status=PASS ;;
    survived) status=${waiver_status:-FAIL} ;;
    line-gone | build-error) status=LEFT ;;
    *) status=FAIL ;;
  esac
  # A row on the known-failures list is reported with its verdict but fails no run; a
  # list line names the row, or the row and its test, as scripts/run_tests.sh reads it
  known_note=""
  if [[ "$status" == FAIL ]] &&
      awk -v t="mutant_$id" -v s="$test" '$1 == t && (NF == 1 || $2 == s) { found = 1 }
        END { exit !found }' dv/tests/cases/known_failures.list 2> /dev/null; then
    known=$((known + 1))
    known_note=" (known failure)"
  else
    case "$status" in
      PASS) passed=$((passed + 1)) ;;
      FAIL) failed=$((failed + 1)) ;;
      *) left=$((left + 1)) ;;
    esac
  fi
  printf 'mutant_%s %s %s %s %s\n' "$id" "$test" "$status" "$verdict" "$detail${waiver:+ ($waiver)}" \
    > "$out/mutant_$id.result"
  printf '%-4s %-12s %-10s %-20s %6s s CPU  %s\n' "$id" "$verdict" "$status" "$test" "$cpu" "$detail$known_note"
done < "$work/results.tsv"
echo "$passed killed or proved equivalent, $left left the table or waived, $known known failures, $failed failed"
[[ $failed -eq 0 ]]
