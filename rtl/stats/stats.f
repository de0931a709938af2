sht_stats_count.sv
sht_stats_wmark.sv
sht_stats.sv
