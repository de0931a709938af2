sht_refill_pkg.sv
sht_refill_starts.sv
sht_refill_queue.sv
sht_refill_land.sv
sht_refill_commit.sv
sht_refill_tags.sv
sht_refill.sv
