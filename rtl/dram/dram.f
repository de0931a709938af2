sht_dram_blk_ring.sv
sht_dram_blk.sv
sht_dram_arb_ffs.sv
sht_dram_arb_dwrr.sv
sht_dram_arb_buf.sv
sht_dram_arb.sv
