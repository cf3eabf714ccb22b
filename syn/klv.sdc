# Kelvin-RTR constraints, 450 MHz, for every block that make synth times (units in ps)

set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Pre-placement allowance for skew and jitter on the ideal clock
set_clock_uncertainty -setup 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set reset_ports [get_ports -quiet rst_n]
set driven_inputs {}
foreach port $data_inputs {
  if {[get_full_name $port] ne "rst_n"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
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

# Reset release
#
# The synchronizer in the top (u_reset_sync) releases the reset of every flop
# on a clock edge, so the recovery and removal checks are timed from it in
# every block. Before placement the reset net has no buffers, and one pin
# driving every reset pin of a tile gives a meaningless delay. We time it as
# an ideal network instead, with zero delay and slew like the ideal clock, and
# budget its latency. The release gets 1,333 ps to a block's rst_n port, as
# the other wires across the array do, and 700 ps more for the buffer tree
# inside the block. In the layout of the input port after global route the
# flow's reset tree reached the farthest of its 1,329 reset pins 574 ps after
# the port at the slow corner, and a tile has about 31 times as many, two or
# three more levels of buffers.
set reset_latency 2033
set reset_sync_cells [get_cells -quiet {u_reset_sync.sync_q*}]

# In a block rst_n is the synchronizer's output. With no driving cell the
# port reaches every reset pin with no delay. The earliest release is the
# synchronizer's fastest clock-to-output (50 ps) with no tree at all.
if {[llength $reset_ports] > 0 && [llength $reset_sync_cells] == 0} {
  set_input_delay -max $reset_latency -clock clk $reset_ports
  set_input_delay -min 50 -clock clk $reset_ports
}

# In the top the synchronizer's output net gets the load of one buffer input,
# the root of the tree, and every pin on it, the rst_n pins of the block
# models included, gets the whole budget as its maximum wire delay. The top
# thus adds the synchronizer's own clock-to-output, which a block counts
# inside its input delay. The models carry the recovery and removal margins
# of their flops as setup and hold checks on rst_n.
if {[llength $reset_sync_cells] > 0} {
  set reset_net [get_nets -of_objects [get_pins u_regs/rst_n]]
  set reset_driver {}
  foreach pin [get_pins -of_objects $reset_net] {
    if {[get_property $pin direction] eq "output"} {
      lappend reset_driver $pin
    }
  }
  set_load -subtract_pin_load 0.51 $reset_net
  set_assigned_delay -net -max -from $reset_driver \
    -to [sta::net_load_pins $reset_net] $reset_latency

  # Exception, asynchronous reset: rst_n asserts asynchronously, and its
  # release reaches the synchronizer's two flops at any time by design. Its
  # only other load is the gate that clears the synchronizer's output, whose
  # other input is still low when rst_n rises.
  set_false_path -from $reset_ports
}

# Exception, static inputs: tile_row, tile_col and port_id are tied to
# constants at each tile instance and never change
set static_ports [get_ports -quiet {tile_row* tile_col* port_id*}]
if {[llength $static_ports] > 0} {
  set_false_path -from $static_ports
}
