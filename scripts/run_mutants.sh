#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its catching test
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
work=build/mutants
jobs="${JOBS:-2}"
mkdir -p "$work"
results="$work/results.tsv"
: > "$results"

if [[ ! -s "$table" ]]; then
  echo "run_mutants: no table at $table" >&2
  echo "0 passed, 1 failed"
  exit 1
fi
command -v ccache > /dev/null 2>&1 && export OBJCACHE=ccache

run_mutant() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6" work="$7"
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv scripts syn Makefile "$copy/"
  local before after
  before=$(sed -n "${line}p" "$copy/$file")
  after=${before/"$old"/"$new"}
  if [[ "$before" == "$after" ]]; then
    echo -e "$id\tline-gone" >> "$work/results.tsv"
    return
  fi
  awk -v n="$line" -v text="$after" 'NR == n { print text; next } { print }' "$copy/$file" > "$copy/$file.new"
  mv "$copy/$file.new" "$copy/$file"
  if ! make -s -C "$copy" tb JOBS=2 > "$copy/build.log" 2>&1; then
    echo -e "$id\tbuild-error" >> "$work/results.tsv"
    return
  fi
  echo "$test mutant_${id}" > "$copy/list"
  if (cd "$copy" && scripts/run_tests.sh build/tb/Vklv_tb_top list /dev/null build/tests 1) > "$copy/test.log" 2>&1; then
    echo -e "$id\tsurvived\t$test" >> "$work/results.tsv"
  elif grep -q "wall-clock time-out" "$copy"/build/tests/*.log; then
    echo -e "$id\ttime-out\t$test" >> "$work/results.tsv"
  else
    echo -e "$id\tkilled\t$test" >> "$work/results.tsv"
  fi
}
export -f run_mutant

grep '^M' "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$work"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_mutant "$@"' _

sort "$results"
killed=$(grep -c $'\tkilled' "$results")
other=$(grep -vc $'\tkilled' "$results")
echo "$killed passed, $other failed"
