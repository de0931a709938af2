--timescale 1ns/1ps
../../../rtl/common/sht_pkg.sv
../../../rtl/common/sht_fifo.sv
../../../rtl/ram/sht_ram_1r1w.sv
-F ../../../rtl/stats/stats.f
tb_stats.sv
