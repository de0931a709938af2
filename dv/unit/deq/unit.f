../../../rtl/common/sht_pkg.sv
../../../rtl/common/sht_fifo.sv
-F ../../../rtl/deq/deq.f
tb_deq.sv
