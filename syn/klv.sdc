# Kelvin-RTR constraints, 450 MHz, for every block that make synth times (units in ps)

set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Pre-placement allowance for skew and jitter on the ideal clock
set_clock_uncertainty -setup 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Ports between units inside a tile get a quarter of the cycle on each side,
# and the tile run times the real path across both units
set_input_delay 555 -clock clk $data_inputs
set_output_delay 555 -clock clk [all_outputs]

proc ports_of {direction patterns} {
  set ports {}
  foreach port [get_ports -quiet $patterns] {
    if {[get_property $port direction] eq $direction} {
      lappend ports $port
    }
  }
  return $ports
}

# Link and APB pins: the partner registers both ends, so a third of the
# cycle is left on each side for the pad and the package
set link_patterns {rx_* tx_* ready* partner_ready* apb_* irq*}
set link_inputs [ports_of input $link_patterns]
set link_outputs [ports_of output $link_patterns]
if {[llength $link_inputs] > 0} {
  set_input_delay 740 -clock clk $link_inputs
}
if {[llength $link_outputs] > 0} {
  set_output_delay 740 -clock clk $link_outputs
}

# Wires across the tile array (row buses, column channels, their credits,
# and configuration and counters between the tiles and the register block)
# are registered at both ends. The wire gets 60 % of the cycle as input and
# output delay, which leaves 0.89 ns for the launching and capturing flops.
set array_patterns {*rowbus_* *rowbuf_* *colch_* *colbuf_* cfg_* table_write*
  counter_select* *counter_value* reason_event*}
set array_inputs [ports_of input $array_patterns]
set array_outputs [ports_of output $array_patterns]
if {[llength $array_inputs] > 0} {
  set_input_delay 1333 -clock clk $array_inputs
}
if {[llength $array_outputs] > 0} {
  set_output_delay 1333 -clock clk $array_outputs
}

# Exception, reset: rst_n is asynchronous, and its recovery is timed after
# placement, once the reset tree is buffered
set_false_path -from [get_ports rst_n]

# Exception, synchronized reset: in the top the reset synchronizer drives the
# asynchronous reset of every flop outside the tiles, unbuffered before
# placement, so its recovery is timed after placement as well
set reset_sync_cells [get_cells -quiet {u_reset_sync.sync_q*}]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from $reset_sync_cells
}

# Exception, static inputs: tile_row, tile_col and port_id are tied to
# constants at each tile instance and never change
set static_ports [get_ports -quiet {tile_row* tile_col* port_id*}]
if {[llength $static_ports] > 0} {
  set_false_path -from $static_ports
}
