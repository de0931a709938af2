# the extra pass of the flag loop reads past the end of the hit vector and writes
# past the end of the flag vectors, so both designs elaborate to the same logic;
# the state ram is a black box after the reset state is taken

[gold]
read_slang --no-synthesis-define --ignore-assertions --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/spill/sht_spill_pkg.sv gold/rtl/common/sht_fifo.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/spill/sht_spill_qhit.sv gold/rtl/spill/sht_spill_state.sv --top sht_spill_state
hierarchy -top sht_spill_state
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox *.u_state_ram
flatten
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/spill/sht_spill_pkg.sv gold/rtl/common/sht_fifo.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/spill/sht_spill_qhit.sv gate/rtl/spill/sht_spill_state.sv --top sht_spill_state
hierarchy -top sht_spill_state
proc
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox *.u_state_ram
flatten
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 2
