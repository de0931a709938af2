sht_regs_table.sv
sht_regs_cfg.sv
sht_regs_status.sv
sht_regs_apb.sv
sht_regs.sv
