# Synthesis of one block to ASAP7 cells (yosys -c syn/synth.tcl)
yosys -import
source syn/config.tcl

set top $::env(KLV_SYN_TOP)
set out_dir $::env(KLV_SYN_OUT)
set blackboxes [expr {[info exists ::env(KLV_SYN_BLACKBOXES)] ? $::env(KLV_SYN_BLACKBOXES) : ""}]
set abc_script [expr {[info exists ::env(KLV_SYN_ABC_SCRIPT)] ? $::env(KLV_SYN_ABC_SCRIPT) \
                        : "$::env(FLOW_HOME)/scripts/abc_speed.script"}]

# Every step runs in one process unless KLV_SYN_STAGE names a stage of a
# split run (see the stages at the end)
set stage [expr {[info exists ::env(KLV_SYN_STAGE)] ? $::env(KLV_SYN_STAGE) : "whole"}]
set parts_dir $out_dir/$top.parts

set dont_use_args {}
foreach cell $dont_use_cells {
  lappend dont_use_args -dont_use $cell
}
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}

proc read_libraries {} {
  global cell_libs macro_libs
  foreach lib [concat $cell_libs $macro_libs] {
    read_liberty -overwrite -setattr liberty_cell -lib $lib
  }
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

proc read_design {} {
  global top blackboxes macro_names tile_units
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
}

# Generic synthesis and flops
proc map_flops {} {
  global platform_dir dff_lib dont_use_args
  synth -top $::top -flatten -noabc -extra-map $platform_dir/../common/lcu_kogge_stone.v
  chformal -remove
  delete t:\$print
  renames -wire
  opt -purge

  techmap -map $platform_dir/yoSys/cells_latch_R.v
  dfflibmap -liberty $dff_lib {*}$dont_use_args
  opt
  setundef -zero
}

# Gates, each module on its own as ABC always does
proc map_gates {constr_file} {
  global driver_cell output_load_ff abc_script lib_args dont_use_args clock_period_ps
  set constr [open $constr_file w]
  puts $constr "set_driving_cell $driver_cell"
  puts $constr "set_load $output_load_ff"
  close $constr
  abc -script $abc_script {*}$lib_args {*}$dont_use_args -constr $constr_file -D $clock_period_ps
}

proc write_netlist {} {
  global top out_dir blackboxes tiehi_cell tielo_cell driver_cell lib_args macro_libs
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell {*}$tiehi_cell -locell {*}$tielo_cell
  insbuf -buf $driver_cell A Y
  check -assert -mapped

  set stat_args $lib_args
  foreach lib $macro_libs {
    lappend stat_args -liberty $lib
  }
  tee -o $out_dir/$top.stat stat {*}$stat_args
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
}

proc selection_of {module} {
  return [string map {\\ \\\\ [ \\[ ] \\] * \\* ? \\?} $module]
}

# Split run. ABC maps each module of the flattened block by itself, so the
# modules can go to separate processes and be joined again unchanged.
#   prepare  reads and maps flops, then writes each module to its own part
#            and an interface-only copy of all of them (parts.il); cells,
#            macros and blackboxed blocks are not parts
#   map      maps the gates of one part (KLV_SYN_PART)
#   finish   joins the mapped parts and writes the netlist
switch -- $stage {
  whole {
    read_libraries
    read_design
    map_flops
    map_gates $out_dir/abc.constr
    write_netlist
  }
  prepare {
    read_libraries
    read_design
    map_flops
    file delete -force $parts_dir
    file mkdir $parts_dir
    set list [open $parts_dir/parts.txt w]
    set index 0
    foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
      incr index
      set part [format "part%03d" $index]
      select =[selection_of $module]
      write_rtlil -selected $parts_dir/$part.il
      select -clear
      puts $list "$part $module"
    }
    close $list
    blackbox *
    write_rtlil $parts_dir/parts.il
  }
  map {
    set part $::env(KLV_SYN_PART)
    set module ""
    set list [open $parts_dir/parts.txt r]
    foreach line [split [string trim [read $list]] "\n"] {
      if {[lindex $line 0] eq $part} {
        set module [lindex $line 1]
      }
    }
    close $list
    if {$module eq ""} {
      error "no part $part in $parts_dir/parts.txt"
    }
    read_rtlil $parts_dir/parts.il
    read_rtlil $parts_dir/$part.il
    select =[selection_of $module]
    map_gates $parts_dir/$part.constr
    write_rtlil -selected $parts_dir/$part.mapped.il.tmp
    select -clear
    file rename -force $parts_dir/$part.mapped.il.tmp $parts_dir/$part.mapped.il
  }
  finish {
    read_libraries
    read_rtlil $parts_dir/parts.il
    set list [open $parts_dir/parts.txt r]
    foreach line [split [string trim [read $list]] "\n"] {
      read_rtlil $parts_dir/[lindex $line 0].mapped.il
    }
    close $list
    hierarchy -check -top $top
    write_netlist
  }
  default {
    error "unknown KLV_SYN_STAGE $stage"
  }
}
