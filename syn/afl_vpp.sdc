# Aflao-VPP constraints: one 600 MHz clock, the whole block or one unit

set clock_period 1666
set port_delay_max [expr {$clock_period / 5.0}]
set port_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
#
# Units register their outputs, so a unit's input arrives one clock-to-output
# and one route after the edge, and its output must leave the same room to
# the register that takes it. A fifth of the period covers both. The early
# figure is a little under the fastest flip-flop clock-to-output of the cell
# library at the fast corner (about 32 ps).
#
# rst_n gets no delay, so reset paths are not timed here. Before placement
# the reset is one unbuffered net to every control register, and its
# estimate says nothing about the buffered tree that layout builds.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]
