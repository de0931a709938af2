--timescale 1ns/1ps
../../../rtl/common/sht_pkg.sv
../../../rtl/ram/sht_ram_1r1w.sv
-F ../../../rtl/mcast/mcast_count.f
tb_mcast_count.sv
