# Kelvin-RTR layout constraints, 450 MHz, for the router and its units (units in ps)

set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

proc ports_of {direction patterns} {
  set ports {}
  foreach port [get_ports -quiet $patterns] {
    if {[get_property $port direction] eq $direction} {
      lappend ports $port
    }
  }
  return $ports
}

# Maximum delays, as in syn/klv.sdc
#
# Ports between units inside a tile get a quarter of the cycle on each side.
# Link and APB pins leave a third of the cycle on each side for the pad and
# the package. Row buses and column channels cross the tile array, are
# registered at both ends and get 60 % of the cycle. Configuration, table
# writes and counters also cross the array, but a unit takes them from the
# tile's own registers, so at a unit's ports they get the quarter cycle.
set_input_delay -max 555 -clock clk $data_inputs
set_output_delay -max 555 -clock clk [all_outputs]

set link_patterns {rx_* tx_* ready* partner_ready* apb_* irq*}
set array_patterns {*rowbus_* *rowbuf_* *colch_* *colbuf_*}
foreach {patterns delay} [list $link_patterns 740 $array_patterns 1333] {
  set inputs [ports_of input $patterns]
  set outputs [ports_of output $patterns]
  if {[llength $inputs] > 0} {
    set_input_delay -max $delay -clock clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $delay -clock clk $outputs
  }
}

# Minimum delays, the same on every port
#
# An input changes no earlier than the fastest clock-to-output of the flop
# that launches it. The negative minimum output delay is the hold time of the
# capturing flop plus the clock skew to it.
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -min -20 -clock clk [all_outputs]

# Reset release
#
# The unit's rst_n is the output of the reset synchronizer in the top, which
# releases it on a clock edge. It reaches the unit as late as the other wires
# across the array (1,333 ps) and no earlier than the minimum input delay
# above. From the port the flow buffers the reset net like any other, so the
# recovery and removal checks of the unit's flops are timed after placement.
set reset_ports [get_ports -quiet rst_n]
set reset_sync_cells [get_cells -quiet {u_reset_sync.* u_reset_sync/*}]
if {[llength $reset_ports] > 0 && [llength $reset_sync_cells] == 0} {
  set_input_delay -max 1333 -clock clk $reset_ports
}

# Exception, asynchronous reset: in the whole router rst_n is the raw reset.
# It asserts asynchronously, and its release reaches the synchronizer's two
# flops at any time by design. The only other load is the gate that clears
# the synchronizer's output, whose other input is still low at the release.
if {[llength $reset_ports] > 0 && [llength $reset_sync_cells] > 0} {
  set_false_path -from $reset_ports
}

# Exception, static inputs: tile_row, tile_col and port_id are tied to
# constants at each tile instance and never change
set static_ports [get_ports -quiet {tile_row* tile_col* port_id*}]
if {[llength $static_ports] > 0} {
  set_false_path -from $static_ports
}
