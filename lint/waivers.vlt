`verilator_config

// package constants serve every unit and the testbench, so one build leaves some unread
lint_off -rule UNUSEDPARAM -file "*rtl/common/sht_pkg.sv"

// outputs left open on purpose are written as empty named connections
lint_off -rule PINCONNECTEMPTY

// the packet length comes from the sideband, so TKEEP is never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/sht_ingress.sv" -match "*i_in_tkeep*"

// FIFO full flags whose room is guaranteed by construction are read only by assertions
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/sht_ingress.sv" -match "*'dec_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/sht_ingress.sv" -match "*'desc_full'*"
