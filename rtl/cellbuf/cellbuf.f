sht_cellbuf_pkg.sv
sht_cellfree_fifo.sv
sht_cellfree.sv
sht_cellbuf_pick.sv
sht_cellbuf_sel.sv
sht_cellbuf.sv
