#!/usr/bin/env bash
# Synthesize the tile, the register block and the top, then time them and print the figures
set -euo pipefail

out=${1:-build/synth}
mkdir -p "$out"
export TMPDIR=/tmp

tile_units=$(tclsh <<< 'source syn/config.tcl; puts $tile_units')

# Each block is read and its flops mapped in one process, then ABC maps the
# gates of every module as a job of its own, largest first, and the block is
# joined again. The netlist is the one a single process writes.
jobs=${SYNTH_JOBS:-3}

prepare() {
  local top=$1
  shift
  KLV_SYN_STAGE=prepare KLV_SYN_TOP=$top KLV_SYN_OUT=$out KLV_SYN_BLACKBOXES="$*" \
    yosys -q -l "$out/$top.log" -c syn/synth.tcl > /dev/null
}

finish() {
  local top=$1
  shift
  KLV_SYN_STAGE=finish KLV_SYN_TOP=$top KLV_SYN_OUT=$out KLV_SYN_BLACKBOXES="$*" \
    yosys -q -l "$out/$top.finish.log" -c syn/synth.tcl > /dev/null
}

# A mapped part is kept in a cache under the digest of everything the map
# stage reads, so a run on an unchanged module copies it instead of running
# ABC again. The digest takes in the part, the interfaces of the whole block,
# the scripts, the libraries and the Yosys version.
cache=${SYNTH_CACHE:-$out.cache}
mkdir -p "$cache"
tool_digest=$( {
  cat syn/synth.tcl syn/config.tcl "$FLOW_HOME/scripts/abc_speed.script"
  tclsh <<< 'source syn/config.tcl; puts [join [concat $cell_libs $macro_libs] "\n"]' | xargs cat
  yosys -V
} | sha256sum | cut -d' ' -f1)

map_part() {
  local top=$1 part=$2
  local parts=$out/$top.parts
  local digest
  digest=$(cat "$parts/parts.il" "$parts/$part.il" <(echo "$tool_digest") | sha256sum | cut -d' ' -f1)
  if [ -f "$cache/$digest.il" ]; then
    cp "$cache/$digest.il" "$parts/$part.mapped.il"
    echo "$top $part cached $digest" >> "$out/map.log"
    return 0
  fi
  KLV_SYN_STAGE=map KLV_SYN_TOP=$top KLV_SYN_OUT=$out KLV_SYN_PART=$part \
    yosys -q -l "$parts/$part.log" -c syn/synth.tcl > /dev/null || return 1
  cp "$parts/$part.mapped.il" "$cache/$digest.il.tmp.$$"
  mv "$cache/$digest.il.tmp.$$" "$cache/$digest.il"
  echo "$top $part mapped $digest" >> "$out/map.log"
}
export -f map_part
export out cache tool_digest

time_netlist() {
  local netlist=$1 blocks=$2 model=$3 libs=$4
  KLV_STA_NETLIST=$out/$netlist KLV_STA_BLOCKS=$blocks KLV_STA_REPORTS=$out \
    KLV_STA_MODEL=$model KLV_STA_LIBS=$libs \
    sta -no_splash -exit syn/sta.tcl > "$out/${netlist%.v}.sta.log" 2>&1
}

# The top is read with the tile and the register block as blackboxes, and
# timed against the timing models written from their own netlists
prepare klv_tile &
tile_job=$!
prepare klv_regs &
regs_job=$!
prepare klv_router klv_tile klv_regs
wait $tile_job
wait $regs_job

rm -f "$out/map.log"
for top in klv_tile klv_regs klv_router; do
  while read -r part module; do
    echo "$(stat -c %s "$out/$top.parts/$part.il") $top $part"
  done < "$out/$top.parts/parts.txt"
done | sort -rn | awk '{ print $2, $3 }' |
  xargs -P "$jobs" -L 1 bash -c 'map_part "$0" "$1" || { echo "synth: ABC failed on $0 $1" >&2; exit 255; }'

finish klv_tile &
tile_job=$!
finish klv_regs &
regs_job=$!
finish klv_router klv_tile klv_regs
wait $tile_job
wait $regs_job

rm -f "$out/summary.txt"
time_netlist klv_tile.v "$tile_units klv_tile" klv_tile "" &
tile_job=$!
time_netlist klv_regs.v klv_regs klv_regs ""
wait $tile_job
time_netlist klv_router.v klv_router "" "$out/klv_tile.lib $out/klv_regs.lib"

# Every block must report, reset pins included
for block in $tile_units klv_tile klv_regs klv_router; do
  if ! grep -Eq "^BLOCK $block(\\$| )" "$out/summary.txt"; then
    echo "synth: no timing figures for $block" >&2
    exit 1
  fi
done
awk '$1 == "BLOCK" && ($13 != "recovery_ps" || $15 != "removal_ps" || $14 !~ /^-?[0-9.]+$/ || $16 !~ /^-?[0-9.]+$/) {
       print "synth: no recovery or removal figure for " $2 > "/dev/stderr"
       failed = 1
     }
     END { exit failed }' "$out/summary.txt"

echo
echo "ASAP7 slow corner, 2222 ps clock, pre-placement (reports in $out)"
echo
printf '%-52s %9s %11s %6s %9s %9s %9s %9s\n' block cells "area um2" macros "WNS ps" "reg2reg" \
  "recovery" "removal"
awk '$1 == "BLOCK" {
       name = $2
       sub(/\$klv_tile\./, " in ", name)
       printf "%-52s %9s %11s %6s %9s %9s %9s %9s\n", name, $4, $6, $8, $10, $12, $14, $16
     }' "$out/summary.txt"
echo
echo "Ten worst paths (tile, register block, top)"
awk '$1 == "PATH" && ($2 == "klv_tile" || $2 == "klv_regs" || $2 == "klv_router") {
       print $7, $2, $3, $5
     }' "$out/summary.txt" | sort -g | head -10 |
  awk '{ printf "%8s ps  %-10s %s -> %s\n", $1, $2, $3, $4 }'
