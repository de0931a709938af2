# the gate also reads u_link when its data is not wanted, and the data is used
# only in the cycle after a read that both designs make, so the link read
# register, the next bypass and the registers that time the read are unmatched
# and proved together. the rams keep their simulated flop arrays: eqy cuts
# u_link and u_next at the array, the other rams are black boxes with proved
# inputs, and u_next gets zero write data while its write enable is low, which
# stores the same values

[gold]
read_slang --no-synthesis-define --ignore-assertions --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/qm/sht_qm_pkg.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/qm/sht_qm_deq.sv --top sht_qm_deq
hierarchy -top sht_qm_deq
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox *.u_state *.u_enq_view *.u_first *.u_second *.u_desc
abstract -value -enablen i_we *.u_next/w:i_wdata
delete t:$anyseq
setundef -undriven -zero *.u_next
flatten
memory_collect
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/qm/sht_qm_pkg.sv gold/rtl/ram/sht_ram_1r1w.sv gate/rtl/qm/sht_qm_deq.sv --top sht_qm_deq
hierarchy -top sht_qm_deq
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox *.u_state *.u_enq_view *.u_first *.u_second *.u_desc
abstract -value -enablen i_we *.u_next/w:i_wdata
delete t:$anyseq
setundef -undriven -zero *.u_next
flatten
memory_collect
opt_clean

[match *]
gold-nomatch u_link.i_re
gate-nomatch u_link.i_re
gold-nomatch u_link.g_flop.rdata_r
gate-nomatch u_link.g_flop.rdata_r
gold-nomatch u_link.o_rdata
gate-nomatch u_link.o_rdata
gold-nomatch link_rdata
gate-nomatch link_rdata
gold-nomatch g_slot*.u_next.i_wdata
gate-nomatch g_slot*.u_next.i_wdata
gold-nomatch g_slot*.u_next.i_we
gate-nomatch g_slot*.u_next.i_we
gold-nomatch g_slot*.u_next.g_flop.mem_wdata
gate-nomatch g_slot*.u_next.g_flop.mem_wdata
gold-nomatch g_slot*.u_next.g_flop.mem_we
gate-nomatch g_slot*.u_next.g_flop.mem_we
gold-nomatch next_we
gate-nomatch next_we
gold-nomatch next_bypass_r
gate-nomatch next_bypass_r
gold-nomatch x_hit_next_r
gate-nomatch x_hit_next_r
gold-nomatch rd_valid_r
gate-nomatch rd_valid_r
gold-nomatch rd_link_r
gate-nomatch rd_link_r

[collect *]
join *

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc yices
