sht_sched_map.sv
sht_sched_ffs.sv
sht_sched.sv
