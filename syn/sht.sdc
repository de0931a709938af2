# one clock at 575 MHz; the library time unit is the picosecond
set period 1739
create_clock -name core_clk -period $period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# ports: 30% of the period outside the block on every side
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {0.3 * $period}] -clock core_clk $inputs
set_input_delay -min 20 -clock core_clk $inputs
set_output_delay -max [expr {0.3 * $period}] -clock core_clk [all_outputs]
set_output_delay -min 20 -clock core_clk [all_outputs]
