# Synthesis of one block to ASAP7 cells (yosys -c syn/synth.tcl)
yosys -import
source syn/config.tcl

set top $::env(KLV_SYN_TOP)
set out_dir $::env(KLV_SYN_OUT)
set blackboxes [expr {[info exists ::env(KLV_SYN_BLACKBOXES)] ? $::env(KLV_SYN_BLACKBOXES) : ""}]

# Cells and macros as blackboxes
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# Design files without the bound checkers, which only simulation reads
proc design_files {list_file} {
  set files {}
  set handle [open $list_file r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {[regexp {^-f\s+(\S+)} $line -> nested]} {
      lappend files {*}[design_files $nested]
    } elseif {$line ne "" && ![string match "*_checker.sv" $line]} {
      lappend files $line
    }
  }
  close $handle
  return $files
}

set slang_args [list -D SYNTHESIS -D KLV_ASAP7_MACROS --keep-hierarchy --top $top \
  {*}[design_files rtl/klv_router.f]]
foreach module [concat $macro_names $blackboxes] {
  lappend slang_args --blackboxed-module $module
}
read_slang {*}$slang_args
setattr -unset init
hierarchy -check -top $top

# Units keep their boundaries; primitives flatten into their users
if {$top eq "klv_tile"} {
  foreach unit $tile_units {
    setattr -mod -set keep_hierarchy 1 "$unit\$*"
  }
}

# The eight row registers of the distribution have the same inputs, and
# merging them would leave one register driving all 64 tiles
if {$top eq "klv_router"} {
  setattr -mod -set keep_hierarchy 1 klv_regs_row*
}

synth -top $top -flatten -noabc -extra-map $platform_dir/../common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
renames -wire
opt -purge

# Flops, then gates
techmap -map $platform_dir/yoSys/cells_latch_R.v
set dont_use_args {}
foreach cell $dont_use_cells {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

set constr_file $out_dir/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell $driver_cell"
puts $constr "set_load $output_load_ff"
close $constr
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
  -constr $constr_file -D $clock_period_ps

splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$tiehi_cell -locell {*}$tielo_cell
insbuf -buf $driver_cell A Y
check -assert -mapped

foreach lib $macro_libs {
  lappend lib_args -liberty $lib
}
tee -o $out_dir/$top.stat stat {*}$lib_args
write_verilog -noexpr -noattr -nohex -nodec $out_dir/$top.v

# A blackbox instance keeps the parameters slang elaborated, which OpenSTA's
# reader does not take, so they are removed from the written netlist
if {$blackboxes ne ""} {
  set handle [open $out_dir/$top.v r]
  set text [read $handle]
  close $handle
  foreach module $blackboxes {
    regsub -all -line "^(\\s*$module) #\\((?:\\n\\s+\\..*)+\\n\\s*\\) " $text {\1 } text
  }
  set handle [open $out_dir/$top.v w]
  puts -nonewline $handle $text
  close $handle
}
