sht_dram_blk.sv
