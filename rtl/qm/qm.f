sht_qm_pkg.sv
sht_qm_desc_free.sv
sht_qm_enq.sv
sht_qm_deq.sv
sht_qm.sv
