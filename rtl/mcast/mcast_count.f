sht_mcast_count.sv
