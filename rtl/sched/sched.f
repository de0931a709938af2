sht_sched_pkg.sv
sht_sched_map.sv
sht_sched_ffs.sv
sht_sched_drr.sv
sht_sched_pick.sv
sht_sched_port.sv
sht_shaper.sv
sht_sched_queue.sv
sht_sched.sv
