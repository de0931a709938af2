../../../rtl/common/sht_pkg.sv
../../../rtl/ram/sht_ram_sp.sv
../../../rtl/ram/sht_ram_1r1w.sv
-F ../../../rtl/regs/regs.f
tb_regs.sv
