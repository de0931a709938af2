../rtl/common/sht_pkg.sv
../rtl/cellbuf/sht_cellbuf_pkg.sv
../rtl/ram/sht_ram_1r1w.sv
../rtl/cellbuf/sht_cellfree_fifo.sv
../rtl/cellbuf/sht_cellfree.sv
sht_cellfree_fv.sv
tb_cellfree_fv.sv
