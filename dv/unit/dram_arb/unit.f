../../../rtl/common/sht_pkg.sv
../../../rtl/common/sht_fifo.sv
../../../rtl/ram/sht_ram_1r1w.sv
-F ../../../rtl/dram/dram.f
tb_dram_arb.sv
