[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 10

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top sht_cellfree_fv sht_pkg.sv sht_cellbuf_pkg.sv sht_ram_1r1w.sv sht_cellfree_fifo.sv sht_cellfree.sv sht_cellfree_fv.sv
prep -top sht_cellfree_fv

[files]
rtl/common/sht_pkg.sv
rtl/cellbuf/sht_cellbuf_pkg.sv
rtl/ram/sht_ram_1r1w.sv
rtl/cellbuf/sht_cellfree_fifo.sv
rtl/cellbuf/sht_cellfree.sv
formal/sht_cellfree_fv.sv
