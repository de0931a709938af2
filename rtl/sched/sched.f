sht_sched_pkg.sv
sht_sched_mode.sv
sht_sched_ffs.sv
sht_sched_drr.sv
sht_sched_pick.sv
sht_sched_port.sv
sht_shaper.sv
sht_sched_visit.sv
sht_sched_queue.sv
sht_sched_class.sv
sht_sched.sv
