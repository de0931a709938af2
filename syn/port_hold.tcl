# Hold repair sees the outputs against one virtual clock latency that spans both corners, so it
# would pad every output path against a difference that no neighbour on the tree sees, and spend
# its buffer budget there. Output hold is left to the corner report, which lifts this exception
# and times each corner with its own span. Inputs stay in the repair, because their paths end at
# registers and need the padding at the slow corner.
set_false_path -hold -to [all_outputs]
