sht_mcast_pkg.sv
sht_mcast_expand.sv
sht_mcast.sv
