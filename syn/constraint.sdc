# Senecio-EC, one 400 MHz clock (ASAP7 units are ps)
set clock_period 2500

# Port delays
# Every unit port faces a register of a neighbouring unit, or a short path
# into one, so each side gets a fifth of the period, 500 ps, for that
# register's clock-to-output or setup and the wire between the units. The
# rest is left to the unit under test.
set input_max [expr {$clock_period * 0.2}]
set output_max [expr {$clock_period * 0.2}]

# The earliest input is the neighbour's register launching after its own
# clock tree and clock-to-output, about 100 ps at the fast corner, so hold at
# our first register is checked against 100 ps and not against zero.
set input_min [expr {$clock_period * 0.04}]

# The receiving register sits behind a clock tree as long as ours and its
# hold time is below our clock-to-output, so an output may change right
# after the edge.
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# Reset is synchronous to clk at the block's edge, so it is timed as data
# with the same delays.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
