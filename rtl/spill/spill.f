sht_spill_pkg.sv
sht_spill_pick.sv
sht_spill_qhit.sv
sht_spill_state.sv
sht_spill_exit.sv
sht_spill_write.sv
sht_spill_flags.sv
sht_spill_walk.sv
sht_spill_tally.sv
sht_spill_turn.sv
sht_spill_blocks.sv
sht_spill.sv
