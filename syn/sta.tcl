# Pre-placement timing of synthesized netlists (sta -exit syn/sta.tcl)
source syn/config.tcl

set netlist $::env(KLV_STA_NETLIST)
set blocks $::env(KLV_STA_BLOCKS)
set report_dir $::env(KLV_STA_REPORTS)
set extra_libs [expr {[info exists ::env(KLV_STA_LIBS)] ? $::env(KLV_STA_LIBS) : ""}]
set model_block [expr {[info exists ::env(KLV_STA_MODEL)] ? $::env(KLV_STA_MODEL) : ""}]

foreach lib [concat $cell_libs $macro_libs $extra_libs] {
  read_liberty $lib
}
# Module names in the netlist, with the suffix slang adds to a parameterized copy
set modules {}
set netlist_file [open $netlist r]
while {[gets $netlist_file line] >= 0} {
  if {[regexp {^module\s+(\S+)\s*\(} $line -> name]} {
    lappend modules [string trimleft $name "\\"]
  }
}
close $netlist_file

proc block_figures {} {
  set cells 0
  set area 0.0
  set macros 0
  foreach inst [get_cells -hierarchical *] {
    if {[get_property $inst is_hierarchical]} {
      continue
    }
    set lib_cell [get_property $inst liberty_cell]
    incr cells
    set area [expr {$area + [get_property $lib_cell area]}]
    if {[string match fake* [get_property $lib_cell name]]} {
      incr macros
    }
  }
  return [list $cells $area $macros]
}

# The rst_n pins of the block models in the top, whose setup and hold checks
# stand for the recovery and removal of the flops inside
proc model_reset_pins {model_cells} {
  set pins {}
  foreach cell [get_cells -quiet *] {
    if {[lsearch -exact $model_cells [get_property $cell ref_name]] >= 0} {
      foreach pin [get_pins -of_objects $cell] {
        if {[get_property $pin lib_pin_name] eq "rst_n"} {
          lappend pins $pin
        }
      }
    }
  }
  return $pins
}

# Worst recovery (max) or removal (min) slack of the reset pins
proc reset_slack {min_max groups} {
  set path_ends [find_timing_paths -path_group $groups -path_delay $min_max \
                   -group_path_count 1]
  if {[llength $path_ends] == 0} {
    return NA
  }
  set slacks {}
  foreach path_end $path_ends {
    lappend slacks [get_property $path_end slack]
  }
  return [format %.1f [tcl::mathfunc::min {*}$slacks]]
}

set model_cells {}
foreach lib $extra_libs {
  lappend model_cells [file rootname [file tail $lib]]
}

# A unit placed several times is timed once per place in the tile, e.g. the
# vc buffer once as a row buffer and once as a column buffer
set summary [open $report_dir/summary.txt a]
foreach block $blocks {
  set places {}
  foreach module $modules {
    if {$module ne $block && ![string match "$block\$*" $module]} {
      continue
    }
    set place [regsub -all {\[[0-9]+\]} $module ""]
    if {[lsearch -exact $places $place] >= 0} {
      continue
    }
    lappend places $place

    # Linking frees the parsed netlist, so it is read again for every block
    read_verilog $netlist
    link_design [string map {[ \\[ ] \\]} $module]
    read_sdc syn/klv.sdc
    set tag [regsub -all {[^A-Za-z0-9_]+} $module _]

    # Reset pins in groups of their own, apart from the data paths
    set reset_groups asynchronous
    set model_pins [model_reset_pins $model_cells]
    if {[llength $model_pins] > 0} {
      group_path -name model_reset -to $model_pins
      lappend reset_groups model_reset
    }

    report_checks -path_group clk -path_delay max -group_path_count 10 -endpoint_path_count 1 \
      -fields {fanout cap slew} -digits 1 > $report_dir/$tag.paths.rpt
    report_check_types -max_delay -violators > $report_dir/$tag.violators.rpt
    report_checks -path_group $reset_groups -path_delay min_max -fields {fanout cap slew} \
      -digits 1 > $report_dir/$tag.reset.rpt

    lassign [block_figures] cells area macros
    set slack [get_property [lindex [find_timing_paths -path_group clk -path_delay max \
                                       -group_path_count 1] 0] slack]

    # Worst path between two flops of the block, with no port on it
    set internal NA
    set internal_paths [find_timing_paths -path_group clk -path_delay max \
                          -from [all_registers -clock_pins] -to [all_registers -data_pins] \
                          -group_path_count 1]
    if {[llength $internal_paths] > 0} {
      set internal [format %.1f [get_property [lindex $internal_paths 0] slack]]
    }
    set recovery [reset_slack max $reset_groups]
    set removal [reset_slack min $reset_groups]
    puts $summary [format "BLOCK %s cells %d area_um2 %.1f macros %d wns_ps %.1f reg2reg_ps %s recovery_ps %s removal_ps %s" \
      $place $cells $area $macros $slack $internal $recovery $removal]
    # Ten worst paths, counting the bits of one bus as one start or end point
    set seen {}
    foreach path_end [find_timing_paths -path_group clk -path_delay max -group_path_count 2000 \
                        -endpoint_path_count 1 -sort_by_slack] {
      set start [get_full_name [get_property $path_end startpoint]]
      set end [get_full_name [get_property $path_end endpoint]]
      set pair [regsub -all {\[[0-9]+\]} "$start $end" ""]
      if {[lsearch -exact $seen $pair] >= 0} {
        continue
      }
      lappend seen $pair
      puts $summary [format "PATH %s %s -> %s slack_ps %.1f" $place $start $end \
        [get_property $path_end slack]]
      if {[llength $seen] == 10} {
        break
      }
    }
    flush $summary

    if {$module eq $model_block} {
      write_timing_model -library_name $block -cell_name $block $report_dir/$block.lib
    }
  }
}
close $summary
