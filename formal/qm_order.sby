[tasks]
bmc
reach

[options]
mode bmc
bmc: depth 16
reach: depth 16
reach: expect fail

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -DFORMAL --top sht_qm_fv sht_pkg.sv sht_ram_1r1w.sv sht_qm_pkg.sv sht_qm_desc_free.sv sht_qm_enq.sv sht_qm_deq.sv sht_qm.sv sht_qm_fv.sv
reach: read_slang -DSYNTHESIS -DFORMAL -DREACH --top sht_qm_fv sht_pkg.sv sht_ram_1r1w.sv sht_qm_pkg.sv sht_qm_desc_free.sv sht_qm_enq.sv sht_qm_deq.sv sht_qm.sv sht_qm_fv.sv
prep -top sht_qm_fv
# memories and registers start at zero, because a random start of the tables
# slows the search about threefold; the simulation runs start from random state
memory_map
setundef -zero -init

[files]
rtl/common/sht_pkg.sv
rtl/ram/sht_ram_1r1w.sv
rtl/qm/sht_qm_pkg.sv
rtl/qm/sht_qm_desc_free.sv
rtl/qm/sht_qm_enq.sv
rtl/qm/sht_qm_deq.sv
rtl/qm/sht_qm.sv
formal/sht_qm_fv.sv
