# Unit constraints of both blocks for synthesis and layout (ASAP7, times in ps)

set clock_period 2083

# port budgets, as for the full design
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625

# A receiver takes its inputs to change no earlier than input_delay_min after
# the clock, so every output has to hold until then and its minimum delay is
# the negative of that. Both ends also count the clock uncertainty, which
# leaves room for skew between the reference registers of the two units.
set output_delay_min [expr {-$input_delay_min}]

# The maximum delays leave 1,408 ps on each side of a boundary, so a path
# between two units is not bounded by the budgets of its two ends. Those
# paths are timed in the runs of each block whole (akb_ec_top, akb_rc_top),
# and the unit runs close only a unit's own paths against these budgets.

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# A unit's ports face registers of the neighbouring units, which hang on the
# same clock tree, so once the tree is built their delays count from the
# clock at one register of the unit (port_reference, named by the layout's
# clock tree hook), at each corner. Before that the clock is ideal and the
# delays count from its edge.
set reference_args {}
if {[info exists ::port_reference]} {
  set reference_args [list -reference_pin $::port_reference]
}

# every input but the clock, and every output
set unit_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk_i {*}$reference_args $unit_inputs
set_input_delay -min $input_delay_min -clock clk_i {*}$reference_args $unit_inputs
set_output_delay -max $output_delay_max -clock clk_i {*}$reference_args [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i {*}$reference_args [all_outputs]

# A unit's rst_ni is the output of the top level's reset synchronizer, which
# releases it on a clock edge, so it keeps the port budget of a data input and
# its recovery and removal checks are real. Only the synchronizer's own input
# is a false path, and it lies outside every unit.

# A whole block holds the synchronizer (u_rst_sync) itself. There rst_ni only
# reaches the asynchronous clear of its two flops, which re-time the release,
# so no path from the port is timed. The cells are looked up from the clock
# tree on, because the reset pins are not timed before.
if {[info exists ::port_reference] && [llength [get_cells -quiet u_rst_sync*]]} {
  set_false_path -from [get_ports rst_ni]
}

# The reset is one unbuffered net until repair after global placement builds
# its tree, so synthesis and placement time data pins only. The clock tree
# hook lifts this exception again.
if {![info exists ::port_reference]} {
  set_false_path -to [all_registers -async_pins]
}
