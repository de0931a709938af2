# Hold repair sees the ports against one virtual clock latency that spans both corners, so it
# would pad every port path against a difference that no neighbour on the tree sees, and spend its
# buffer budget there. Port hold is left to the corner report, which lifts these exceptions and
# times each corner with its own span.
set_false_path -hold -from [delete_from_list [all_inputs] [get_ports i_clk]]
set_false_path -hold -to [all_outputs]
