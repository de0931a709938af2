sht_ingress.sv
