# the extra pass of the block loop reads past the end of the candidate vector and
# writes past the end of the per-block results, which both elaborations drop

[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/sched/sht_sched_ffs.sv --top sht_sched_ffs
hierarchy -top sht_sched_ffs
proc
memory_collect
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gate/rtl/sched/sht_sched_ffs.sv --top sht_sched_ffs
hierarchy -top sht_sched_ffs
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
