../../../rtl/common/sht_pkg.sv
../../../rtl/common/sht_fifo.sv
../../../rtl/ram/sht_ram_sp.sv
../../../rtl/ram/sht_ram_1r1w.sv
-F ../../../rtl/refill/refill.f
tb_refill.sv
