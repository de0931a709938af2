# one clock at 575 MHz; the library time unit is the picosecond
set clk_period 1739
create_clock -name core_clk -period $clk_period [get_ports i_clk]

# Ports are timed against a virtual clock of the same period. The layout gives it the arrival of
# core_clk at the registers, as a neighbour on the same clock tree would see it.
create_clock -name core_clk_ports -period $clk_period

# Setup keeps 50 ps for jitter and skew. Hold compares one edge with itself, so it keeps 10 ps,
# and back-to-back registers need no delay cells at the fast corner.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# ports: 30% of the period outside the block on every side, and 20 ps at least
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock core_clk_ports $inputs
set_input_delay -min 20 -clock core_clk_ports $inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock core_clk_ports [all_outputs]
set_output_delay -min 20 -clock core_clk_ports [all_outputs]

# The reset fans out to every register and gets its buffer tree only at placement, so an
# unplaced netlist (RESET_UNBUFFERED set) leaves it untimed. The layout times it like any input.
if {[info exists ::env(RESET_UNBUFFERED)] && $::env(RESET_UNBUFFERED)} {
  set_false_path -from [get_ports i_rst_n]
}
