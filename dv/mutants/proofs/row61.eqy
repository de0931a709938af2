# the gate also reads the reservation copy of the charge ram for ops that are not
# reservations and when no op is valid. its word goes into rsv_charge_r for every
# op, but that register is used only in the cycle after a reservation, for which
# both designs read the copy in the cycle before. the read enable, the read
# register and the charge path of the copy are unmatched, and the op and
# reservation registers are proved in one partition with them. row61_view.sv
# compares the apply flag a cycle late, so that flag, which is the op valid
# register, is not cut at the output. the rams keep their simulated flop arrays

[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/admit/sht_admit_pkg.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/admit/sht_admit_qcnt.sv gold/dv/mutants/proofs/row61_view.sv --top row61_view
hierarchy -top row61_view
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
setundef -zero -init
flatten
memory_collect
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/admit/sht_admit_pkg.sv gold/rtl/ram/sht_ram_1r1w.sv gate/rtl/admit/sht_admit_qcnt.sv gold/dv/mutants/proofs/row61_view.sv --top row61_view
hierarchy -top row61_view
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
setundef -zero -init
flatten
memory_collect
opt_clean

[match *]
gold-nomatch u_qcnt.u_charge_rsv.i_re
gate-nomatch u_qcnt.u_charge_rsv.i_re
gold-nomatch u_qcnt.u_charge_rsv.g_flop.rdata_r
gate-nomatch u_qcnt.u_charge_rsv.g_flop.rdata_r
gold-nomatch u_qcnt.u_charge_rsv.o_rdata
gate-nomatch u_qcnt.u_charge_rsv.o_rdata
gold-nomatch u_qcnt.rsv_charge*
gate-nomatch u_qcnt.rsv_charge*
gold-nomatch op_apply
gate-nomatch op_apply
gold-nomatch u_qcnt.o_op_apply
gate-nomatch u_qcnt.o_op_apply

[collect *]
join *

[partition *]
merge *rsv_* *op_*

[strategy sby]
use sby
depth 5
engine smtbmc yices
