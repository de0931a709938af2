--timescale 1ns/1ps
../../../rtl/common/sht_pkg.sv
../../../rtl/ram/sht_ram_1r1w.sv
-F ../../../rtl/qm/qm.f
tb_qm_pkg.sv
tb_qm.sv
