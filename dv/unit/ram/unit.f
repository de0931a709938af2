--timescale 1ns/1ps
+define+SYNTHESIS
-F ../../../rtl/ram/model/macros.f
../../../rtl/ram/sht_ram_1r1w.sv
../../../rtl/ram/sht_ram_sp.sv
tb_ram_check.sv
tb_ram_sp_check.sv
tb_ram.sv
