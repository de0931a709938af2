sht_mcast.sv
