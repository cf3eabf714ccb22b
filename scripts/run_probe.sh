#!/usr/bin/env bash
# Runs one top-level test with the lost-cycle probes on and sums their counts per point
set -u
bin="$1"
out="$2"
test="${3:-uniform_random}"
seed="${4:-uniform_a}"

if [[ ! -x "$bin" ]]; then
  echo "run_probe: no testbench binary at $bin" >&2
  exit 1
fi
mkdir -p "$out"
log="$out/${test}__${seed}.log"
timeout 1800 "$bin" "+TEST=$test" "+SEED=$seed" +PROBE +verilator+rand+reset+2 \
  "+verilator+seed+$(printf '%s' "$seed" | cksum | cut -d' ' -f1 | cut -c1-9)" > "$log" 2>&1
grep -E "^uniform:|^FIGURE|^TEST .* (PASS|FAIL)" "$log"

# A run whose probes printed nothing has not measured anything
if ! grep -q "^PROBE" "$log"; then
  echo "run_probe: no PROBE lines in $log" >&2
  exit 1
fi

awk '/^PROBE/ {
  kind = $2
  points[kind]++
  for (i = 4; i < NF; i += 2) {
    if (!((kind, $i) in count)) order[kind] = order[kind] " " $i
    count[kind, $i] += $(i + 1)
    total[kind] += $(i + 1)
  }
}
END {
  split("input rowbuf colch output", kinds, " ")
  for (k = 1; k <= 4; k++) {
    kind = kinds[k]
    if (!(kind in points)) { print "run_probe: no " kind " probes"; bad = 1; continue }
    printf "%s: %d probes, %d cycles summed\n", kind, points[kind], total[kind]
    n = split(order[kind], causes, " ")
    for (c = 1; c <= n; c++) {
      printf "  %-18s %10d %6.2f%%\n", causes[c], count[kind, causes[c]], 100 * count[kind, causes[c]] / total[kind]
    }
  }
  exit bad
}' "$log"
