# the gate reads the active bank in every cycle and the other bank with each
# read, so a read port's word changes in cycles after no read. row73_view.sv
# compares each port's word only in the cycle after a read of that port, which
# both designs make from the same bank and address. every user of the read ports
# takes the word only then: admission in stage 1 of a request, the spill exit
# scan, refill and the DRAM arbiter in the cycle after their own read, the
# scheduler in visit stage 2 and replication while its group load is fresh. the
# table is proved at 8 entries of 4 bits with two read ports, since the line
# does not depend on the size. the read data registers of the banks are
# unmatched, because they differ in cycles with no read

[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/ram/sht_ram_sp.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/regs/sht_regs_table.sv gold/dv/mutants/proofs/row73_view.sv --top row73_view
hierarchy -top row73_view
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
memory_collect
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/ram/sht_ram_sp.sv gold/rtl/ram/sht_ram_1r1w.sv gate/rtl/regs/sht_regs_table.sv gold/dv/mutants/proofs/row73_view.sv --top row73_view
hierarchy -top row73_view
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
memory_collect
flatten
memory_map
opt_clean

[match *]
gold-nomatch *bank_re*
gate-nomatch *bank_re*
gold-nomatch *u_bank.i_re*
gate-nomatch *u_bank.i_re*
gold-nomatch *u_bank.o_rdata*
gate-nomatch *u_bank.o_rdata*
gold-nomatch *rdata_r*
gate-nomatch *rdata_r*
gold-nomatch *bank_rdata*
gate-nomatch *bank_rdata*
gold-nomatch u_table.rd_data*
gate-nomatch u_table.rd_data*
gold-nomatch rd_data*
gate-nomatch rd_data*
gold-nomatch *o_rd_data*
gate-nomatch *o_rd_data*

[collect *]
join *

[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc yices
