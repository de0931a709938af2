# eop_was_sop_r resets to 1 in the gate, so it and the desc fifo push that
# qualifies it stay unmatched and are proved together from the reset state

[gold]
read_slang --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/common/sht_fifo.sv gold/rtl/ram/model/fakeregfile_128x64.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/ingress/sht_ingress.sv --top sht_ingress
hierarchy -top sht_ingress
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_128x64*
flatten
opt_clean

[gate]
read_slang --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/common/sht_fifo.sv gold/rtl/ram/model/fakeregfile_128x64.sv gold/rtl/ram/sht_ram_1r1w.sv gate/rtl/ingress/sht_ingress.sv --top sht_ingress
hierarchy -top sht_ingress
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_128x64*
flatten
opt_clean

[match *]
gold-nomatch eop_was_sop_r
gate-nomatch eop_was_sop_r
gold-nomatch eop_pending_r
gate-nomatch eop_pending_r
gold-nomatch desc_in
gate-nomatch desc_in
gold-nomatch u_desc_fifo.i_data
gate-nomatch u_desc_fifo.i_data
gold-nomatch u_desc_fifo.i_push
gate-nomatch u_desc_fifo.i_push
gold-nomatch u_desc_fifo.push_ok
gate-nomatch u_desc_fifo.push_ok

[collect *]
join *

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc yices
