sht_tb_if.sv
sht_tb_pkg.sv
sht_tb_tests_pkg.sv
sht_tb_mig_pkg.sv
tb_top.sv
