sht_deq.sv
