../../../rtl/common/sht_pkg.sv
../../../rtl/ram/sht_ram_sp.sv
../../../rtl/ram/sht_ram_1r1w.sv
-F ../../../rtl/cellbuf/cellbuf.f
tb_cellbuf_pkg.sv
tb_cellbuf.sv
