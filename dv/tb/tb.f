sht_tb_if.sv
sht_tb_pkg.sv
sht_tb_tests_pkg.sv
sht_tb_mig_pkg.sv
sht_tb_sched_pkg.sv
sht_tb_adm_pkg.sv
sht_tb_mcast_pkg.sv
sht_tb_rate_pkg.sv
sht_tb_timing_pkg.sv
sht_tb_limits_pkg.sv
tb_top.sv
../model/sht_model_sched.c
