sht_pkg.sv
sht_fifo.sv
sht_lfsr.sv
../ram/sht_ram_sp.sv
../ram/sht_ram_1r1w.sv
