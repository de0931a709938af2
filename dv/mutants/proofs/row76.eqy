# the gate sets qcfg_fire_r at reset, which loads the queue's spill enable and
# exit threshold from the configuration port in the cycle after reset. both are
# loaded again in the cycle after every configuration read, which is also the
# cycle after the occupancy read is taken, and are used only with the occupancy
# answer. row76_view.sv gives that answer two cycles after the read is taken, as
# the admission unit does (timed by the configuration read, which the scan makes
# in the cycle it takes the occupancy read), so the loaded values are never used
# before a reload.
# the fire flag and the two loaded registers are unmatched, and with them the
# answer timing of the view

[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/spill/sht_spill_pkg.sv gold/rtl/spill/sht_spill_pick.sv gold/rtl/spill/sht_spill_exit.sv gold/dv/mutants/proofs/row76_view.sv --top row76_view
hierarchy -top row76_view
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
setundef -zero -init
flatten
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/spill/sht_spill_pkg.sv gold/rtl/spill/sht_spill_pick.sv gate/rtl/spill/sht_spill_exit.sv gold/dv/mutants/proofs/row76_view.sv --top row76_view
hierarchy -top row76_view
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
setundef -zero -init
flatten
opt_clean

[match *]
gold-nomatch u_exit.qcfg_fire_r
gate-nomatch u_exit.qcfg_fire_r
gold-nomatch u_exit.q_spill_en_r
gate-nomatch u_exit.q_spill_en_r
gold-nomatch u_exit.spill_exit_r
gate-nomatch u_exit.spill_exit_r
gold-nomatch taken_r
gate-nomatch taken_r
gold-nomatch answer_r
gate-nomatch answer_r
gold-nomatch u_exit.i_occ_resp_valid
gate-nomatch u_exit.i_occ_resp_valid

[collect *]
join *

[strategy sby]
use sby
depth 4
engine smtbmc yices
