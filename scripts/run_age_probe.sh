#!/usr/bin/env bash
# Runs the 33-flit line of the minimum-threshold age test with the age probe on, and
# splits the longest head waits by the point where they were spent
set -u
bin="$1"
out="$2"
limit="${3:-2100}"
test=hotspot_age_min
seed=hotspot_age_min_33flit_a

if [[ ! -x "$bin" ]]; then
  echo "run_age_probe: no testbench binary at $bin" >&2
  exit 1
fi
mkdir -p "$out"
log="$out/${test}__${seed}.log"
timeout 1800 "$bin" "+TEST=$test" "+SEED=$seed" +HOTSPOT_FLITS=33 "+AGE_TRACE=$limit" \
  +verilator+rand+reset+2 "+verilator+seed+$(printf '%s' "$seed" | cksum | cut -d' ' -f1 | cut -c1-9)" \
  > "$log" 2>&1
grep -E "^FIGURE|^TEST .* (PASS|FAIL)|^AGE_MAX" "$log" | tail -8

# A run that traced nothing has not measured anything
if ! grep -q "^AGE_MAX" "$log"; then
  echo "run_age_probe: no AGE_MAX lines in $log" >&2
  exit 1
fi

# Mean split of the heads past the limit, and the longest of them
awk -v limit="$limit" '/^AGE_TRACE/ {
  match($0, /whole [0-9]+/)
  whole = substr($0, RSTART + 6, RLENGTH - 6) + 0
  split($0, parts, ": ")
  split(parts[2], spent, ", ")
  for (s = 1; s <= 5; s++) {
    m = split(spent[s], words, " ")
    for (w = 1; w <= m; w++) if (words[w] ~ /^[0-9]+$/) { sum[s] += words[w]; break }
  }
  heads++
  if (whole > worst) { worst = whole; worst_line = $0 }
}
END {
  if (heads == 0) { print "run_age_probe: no head waited past " limit " cycles"; exit 0 }
  printf "%d heads waited past %d cycles; mean cycles spent: input queue %.0f, to the row-buffer front %.0f, at the row-buffer front %.0f, to the column-buffer front %.0f, at the column-buffer front %.0f\n", heads, limit, sum[1] / heads, sum[2] / heads, sum[3] / heads, sum[4] / heads, sum[5] / heads
  print "longest: " worst_line
}' "$log"
