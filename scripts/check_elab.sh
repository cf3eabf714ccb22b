#!/usr/bin/env bash
# Fails unless the Yosys elaboration log reached its clean marker
log="$1"
if [[ ! -s "$log" ]]; then
  echo "elab: no log at $log" >&2
  exit 1
fi
if ! grep -q "ELAB result: clean" "$log"; then
  echo "elab: $log did not finish clean" >&2
  grep -E "Warning|ERROR|Error" "$log" | head -40 >&2
  exit 1
fi
grep -E "^Found and reported|problems" "$log" || true
echo "elab: $log clean"
