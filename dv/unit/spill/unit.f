--timescale 1ns/1ps
../../../rtl/common/sht_pkg.sv
../../../rtl/common/sht_fifo.sv
../../../rtl/ram/sht_ram_1r1w.sv
../../../rtl/cellbuf/sht_cellbuf_pkg.sv
-F ../../../rtl/spill/spill.f
tb_spill.sv
