sht_admit_pkg.sv
sht_admit_rules.sv
sht_admit_qcnt.sv
sht_admit_flops.sv
sht_admit_wred.sv
sht_admit_credit.sv
sht_admit_limits.sv
sht_admit_dram.sv
sht_admit.sv
