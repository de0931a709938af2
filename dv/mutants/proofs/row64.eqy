# the extra pass of the reset loop writes past the end of the candidate array,
# which both elaborations drop, so the two designs are the same logic

[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/cellbuf/sht_cellbuf_pkg.sv gold/rtl/cellbuf/sht_cellbuf_pick.sv --top sht_cellbuf_pick
hierarchy -top sht_cellbuf_pick
proc
memory_collect
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/cellbuf/sht_cellbuf_pkg.sv gate/rtl/cellbuf/sht_cellbuf_pick.sv --top sht_cellbuf_pick
hierarchy -top sht_cellbuf_pick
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
