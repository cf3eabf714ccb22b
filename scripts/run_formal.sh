#!/usr/bin/env bash
# Runs every SymbiYosys proof under formal/ and prints one verdict a line
set -u
out="$(realpath -m "${1:-build/formal}")"
jobs="${2:-2}"
limit="${FORMAL_TIMEOUT:-600}"
mkdir -p "$out"

run_proof() {
  local sby="$1" out="$2" limit="$3"
  local name verdict
  name=$(basename "$sby" .sby)
  (cd formal && timeout "$limit" sby -f "$name.sby" -d "$out/$name") > "$out/$name.log" 2>&1
  verdict=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -1 | cut -d'(' -f2)
  [[ -z "$verdict" ]] && verdict="TIMEOUT"
  local elapsed
  elapsed=$(grep -o 'Elapsed clock time.*' "$out/$name.log" | tail -1 | sed 's/.*(\([0-9]*\))/\1/')
  echo "$name $verdict ${elapsed:-?}s" > "$out/$name.result"
}
export -f run_proof

command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
rm -f "$out"/*.result
ls formal/*.sby | xargs -P "$jobs" -I{} bash -c 'run_proof "$0" "$1" "$2"' {} "$out" "$limit"

status=0
for sby in formal/*.sby; do
  result="$out/$(basename "$sby" .sby).result"
  if [[ ! -f "$result" ]]; then
    echo "$(basename "$sby" .sby) NORESULT"
    status=1
    continue
  fi
  cat "$result"
  grep -q " PASS " "$result" || status=1
done
exit $status
