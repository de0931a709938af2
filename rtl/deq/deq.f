sht_deq_resv.sv
sht_deq.sv
