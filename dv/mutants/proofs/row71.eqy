# the cap limit is registered beside the cap and the rate, so cap_less_rate_r is
# always cap_r - rate_r after the first cycle. a level equal to it then reaches
# the cap on both branches, and the two compares give the same next level. the
# induction needs the registers of the previous cycle, so the proof runs two deep

[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/sched/sht_sched_pkg.sv gold/rtl/sched/sht_shaper.sv --top sht_shaper
hierarchy -top sht_shaper
proc
memory_collect
flatten
memory_map
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/common/sht_pkg.sv gold/rtl/sched/sht_sched_pkg.sv gate/rtl/sched/sht_shaper.sv --top sht_shaper
hierarchy -top sht_shaper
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
depth 3
engine smtbmc yices
