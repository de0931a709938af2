# the extra pass of the group loop reads past the end of the request vector and
# writes past the end of the per-group results, which both elaborations drop

[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/dram/sht_dram_arb_ffs.sv --top sht_dram_arb_ffs
hierarchy -top sht_dram_arb_ffs
proc
memory_collect
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gate/rtl/dram/sht_dram_arb_ffs.sv --top sht_dram_arb_ffs
hierarchy -top sht_dram_arb_ffs
proc
memory_collect
flatten
memory_map
opt_clean

[collect *]
join *

[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc yices
