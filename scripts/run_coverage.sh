#!/usr/bin/env bash
# Runs the regression list on the coverage testbench, merges the results and reports rtl/
# Usage: run_coverage.sh BINARY OUT [JOBS]
set -u
bin="$1"
out="$2"
jobs="${3:-3}"
list="${KLV_COV_LIST:-dv/tests/cases/regression.list}"
exclusions=dv/coverage/exclusions
target=90

fail() {
  echo "run_coverage: $*" >&2
  echo "coverage: FAIL"
  exit 1
}

[[ -x "$bin" ]] || fail "no coverage testbench at $bin"
[[ -s "$list" ]] || fail "empty or missing list $list"
[[ -f "$exclusions" ]] || fail "missing exclusion file $exclusions"
command -v verilator_coverage > /dev/null 2>&1 || fail "verilator_coverage is not on PATH"

# At most four full-size runs at once, fewer if memory is short. A run is planned at 1 GB
# until it is measured with the tile's coverage points registered once.
run_mb="${KLV_COV_RUN_MB:-1000}"
available_kb=$(awk '/MemAvailable/ {print $2}' /proc/meminfo)
memory_jobs=$((available_kb / (run_mb * 1024)))
((memory_jobs < 1)) && memory_jobs=1
((jobs > memory_jobs)) && jobs=$memory_jobs
((jobs > 4)) && jobs=4

# Every line of the list runs. KLV_COV_SKIP, an extended regular expression of test names,
# leaves lines out for a quicker look, and the report names each of them.
rm -rf "$out/runs" "$out/annotated"
mkdir -p "$out/runs"
grep -v '^\s*#' "$list" | awk 'NF >= 2' > "$out/runs/all.list"
awk -v skip="${KLV_COV_SKIP:-}" 'skip == "" || $1 !~ skip' \
  "$out/runs/all.list" > "$out/runs/selected.list"
left_out=$(($(wc -l < "$out/runs/all.list") - $(wc -l < "$out/runs/selected.list")))

run_one() {
  local bin="$1" out="$2" test="$3" seed="$4" limit="$5"
  shift 5
  local name="${test}__${seed}"
  local start=$SECONDS
  # Coverage counters slow the run, so the list's wall-clock limit is doubled
  local measure=()
  [[ -x /usr/bin/time ]] && measure=(/usr/bin/time -f "%M %U %S" -o "$out/runs/$name.usage")
  timeout $((limit * 2)) "${measure[@]}" "$bin" "+TEST=$test" "+SEED=$seed" "$@" +verilator+rand+reset+2 \
    "+verilator+seed+$(printf '%s' "$seed" | cksum | cut -d' ' -f1 | cut -c1-9)" \
    "+verilator+coverage+file+$out/runs/$name.dat" > "$out/runs/$name.log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [[ $rc -eq 0 ]] && grep -q "^TEST $test SEED $seed PASS" "$out/runs/$name.log"; then
    verdict=PASS
  elif [[ $rc -eq 124 ]]; then
    verdict=TIMEOUT
  fi
  echo "$test $seed $verdict $((SECONDS - start))" > "$out/runs/$name.result"
}
export -f run_one

# KLV_COV_RESULTS names the result folder of a regression already run on this build, as in
# CI, whose data files and verdicts are taken instead of running the list again
if [[ -n "${KLV_COV_RESULTS:-}" ]]; then
  echo "run_coverage: data of $(wc -l < "$out/runs/selected.list") runs from $KLV_COV_RESULTS, $left_out left out"
  while read -r test seed _; do
    name="${test}__${seed}"
    [[ -s "$KLV_COV_RESULTS/$name.dat" ]] && ln -sfn "$(realpath "$KLV_COV_RESULTS/$name.dat")" "$out/runs/$name.dat"
    if [[ -s "$KLV_COV_RESULTS/$name.result" ]]; then
      head -1 "$KLV_COV_RESULTS/$name.result" | cut -d' ' -f1-4 > "$out/runs/$name.result"
    else
      echo "$test $seed NORESULT 0" > "$out/runs/$name.result"
    fi
  done < "$out/runs/selected.list"
else
  echo "run_coverage: $(wc -l < "$out/runs/selected.list") runs, $jobs at a time, $left_out left out"
  start=$SECONDS
  # The runs with the longest expected times start first, so that they do not set the wall
  # time alone. A line without a run time counts as a minute, as in make regress.
  awk '{
      limit = 900; expected = 60; extra = ""
      for (i = 3; i <= NF; i++) {
        if ($i ~ /^\+/) extra = extra " " $i
        else if ($i ~ /^~[0-9]+$/) expected = substr($i, 2)
        else if ($i ~ /^[0-9]+$/) limit = $i
        else { print "run_coverage: cannot read list line: " $0 > "/dev/stderr"; bad = 1 }
      }
      print expected, NR, $1, $2, limit extra
    }
    END { exit bad }' "$out/runs/selected.list" > "$out/runs/order.txt" || fail "unreadable list line"
  sort -k1,1nr -k2,2n "$out/runs/order.txt" | cut -d' ' -f3- |
    xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$bin" "$out"
  echo "run_coverage: runs took $((SECONDS - start)) s"
fi

# Every run must leave its data file; a run that failed its test still counts its points
missing=0
while read -r test seed _; do
  name="${test}__${seed}"
  read -r _ _ verdict wall < "$out/runs/$name.result"
  usage=""
  if [[ -s "$out/runs/$name.usage" ]]; then
    usage=$(tail -1 "$out/runs/$name.usage" | awk '{ printf ", %.0f s CPU, %.0f MB", $2 + $3, $1 / 1024 }')
  fi
  echo "  $verdict $test $seed ($wall s$usage)"
  if [[ ! -s "$out/runs/$name.dat" ]]; then
    echo "  no coverage data from $test $seed"
    missing=$((missing + 1))
  fi
done < "$out/runs/selected.list"

# Merge, then keep line and branch points for the line report and cover points apart
verilator_coverage --write "$out/merged.dat" "$out"/runs/*.dat || fail "merge failed"
grep -av $'\x01t\x02user\x01' "$out/merged.dat" > "$out/code.dat"
verilator_coverage --annotate-min 1 --write-info "$out/code.info" "$out/code.dat" ||
  fail "lcov export failed"
verilator_coverage --annotate-min 1 --annotate-all --annotate "$out/annotated" "$out/merged.dat" \
  > /dev/null || fail "annotation failed"

# Per-file figures for rtl/, less the excluded files and lines. A line counts once
# whatever the number of instances, hit if any instance ran it. A branch is an if,
# else if, else or case-item arm, with the same rule across instances.
gawk -v target="$target" -v report="$out/report.txt" '
  function excluded_line(f, l) { return (f in whole) || ((f, l) in skip) }

  # Counters are set before use: gawk 5.2.1 corrupts array elements that are
  # read before they are ever assigned
  function touch(f) {
    if (f in files) return
    files[f] = 1; lines[f] = 0; lines_hit[f] = 0; branches[f] = 0; branches_hit[f] = 0
  }
  ARGIND == 1 {
    if ($0 ~ /^\s*(#|$)/) next
    if (NF < 2) { printf "exclusion without a reason: %s\n", $0; unreasoned++; next }
    split($1, spec, ":")
    if (spec[2] == "") { whole[spec[1]] = 1; next }
    n = split(spec[2], ranges, ",")
    for (r = 1; r <= n; r++) {
      m = split(ranges[r], ends, "-")
      for (l = ends[1] + 0; l <= ends[m] + 0; l++) skip[spec[1], l] = 1
    }
    next
  }
  ARGIND == 2 && /^SF:/ { file = substr($0, 4); seen[file] = 1; next }
  ARGIND == 2 && /^DA:/ {
    if (file !~ /^rtl\//) next
    split(substr($0, 4), da, ",")
    if (excluded_line(file, da[1])) { excluded_lines++; next }
    touch(file); lines[file]++; if (da[2] > 0) lines_hit[file]++
    next
  }
  ARGIND == 3 && /^C / {
    count = $NF
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, fields, "\001")
    delete point
    for (i = 2; i <= n; i++) { split(fields[i], kv, "\002"); point[kv[1]] = kv[2] }
    file = point["f"]
    if (file !~ /^rtl\//) next
    if (point["t"] != "branch" && !(point["t"] == "line" && point["o"] ~ /^(if|else|elsif|case)$/)) next
    if (excluded_line(file, point["l"])) { excluded_branches++; next }
    id = file SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["t"]
    touch(file)
    if (!(id in arm)) arm[id] = 0
    arm[id] += count; arm_file[id] = file
    next
  }
  function pct(hit, all) { return all ? sprintf("%5.1f", 100 * hit / all) : "    -" }
  END {
    for (w in whole) if (!(w in seen)) printf "note: excluded %s has no line points\n", w
    for (id in arm) { branches[arm_file[id]]++; if (arm[id] > 0) branches_hit[arm_file[id]]++ }
    printf "%-34s %18s %18s\n", "file", "lines", "branches" > report
    n = asorti(files, sorted)
    for (i = 1; i <= n; i++) {
      f = sorted[i]
      line_total += lines[f]; line_hit += lines_hit[f]
      branch_total += branches[f]; branch_hit += branches_hit[f]
      printf "%-34s %5d/%5d %5s%% %5d/%5d %5s%%\n", f, lines_hit[f], lines[f], pct(lines_hit[f], lines[f]),
        branches_hit[f], branches[f], pct(branches_hit[f], branches[f]) > report
      if (100 * lines_hit[f] < target * lines[f] || 100 * branches_hit[f] < target * branches[f])
        under = under " " f
    }
    printf "%-34s %5d/%5d %5s%% %5d/%5d %5s%%\n", "total", line_hit, line_total, pct(line_hit, line_total),
      branch_hit, branch_total, pct(branch_hit, branch_total) > report
    printf "excluded: %d lines, %d branch points\n", excluded_lines, excluded_branches > report
    printf "files under %d%%:%s\n", target, (under == "" ? " none" : under) > report
    if (unreasoned) exit 1
    exit !(line_total > 0 && under == "")
  }
' "$exclusions" "$out/code.info" "$out/code.dat"
code_ok=$?
cat "$out/report.txt"

# Cover properties, summed over the instances of their module
gawk '
  /^C / {
    count = $NF
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, fields, "\001")
    delete point
    for (i = 2; i <= n; i++) { split(fields[i], kv, "\002"); point[kv[1]] = kv[2] }
    if (point["t"] != "user") next
    id = point["f"] ":" point["l"] " " point["o"]
    if (!(id in hits)) hits[id] = 0
    hits[id] += count
  }
  END {
    n = asorti(hits, sorted)
    for (i = 1; i <= n; i++) {
      printf "%12d  %s\n", hits[sorted[i]], sorted[i]
      if (hits[sorted[i]] == 0) missed++
    }
    printf "cover points: %d, not hit: %d\n", n, missed
    exit !(n > 0 && missed == 0)
  }
' "$out/merged.dat" > "$out/cover_points.txt"
cover_ok=$?
cat "$out/cover_points.txt"

failed=$(grep -lv ' PASS ' "$out"/runs/*.result | wc -l)
echo "runs: $(ls "$out"/runs/*.result | wc -l), test failures among them: $failed, left out: $left_out"
awk 'NF >= 2' "$list" | grep -v '^\s*#' | while read -r test seed _; do
  grep -q "^$test $seed\b" "$out/runs/selected.list" || echo "  left out by KLV_COV_SKIP: $test $seed"
done
if ls "$out"/runs/*.usage > /dev/null 2>&1; then
  tail -qn1 "$out"/runs/*.usage | awk '
    { cpu += $2 + $3; if ($1 > peak) peak = $1 }
    END { printf "largest run: %.0f MB, CPU time of all runs: %.0f s\n", peak / 1024, cpu }'
fi
echo "annotated sources: $out/annotated"
if ((missing > 0)); then
  fail "$missing runs left no coverage data"
fi
if ((code_ok != 0 || cover_ok != 0)); then
  echo "coverage: FAIL (line and branch target $target% in every file, every cover point hit)"
  exit 1
fi
echo "coverage: PASS"
