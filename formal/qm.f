../rtl/common/sht_pkg.sv
../rtl/ram/sht_ram_1r1w.sv
../rtl/qm/sht_qm_pkg.sv
../rtl/qm/sht_qm_desc_free.sv
../rtl/qm/sht_qm_enq.sv
../rtl/qm/sht_qm_deq.sv
../rtl/qm/sht_qm.sv
sht_qm_fv.sv
tb_qm_fv.sv
