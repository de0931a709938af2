common/sht_pkg.sv
common/sht_fifo.sv
common/sht_lfsr.sv
ram/sht_ram_sp.sv
ram/sht_ram_1r1w.sv
-F regs/regs.f
-F mcast/mcast.f
-F ingress/ingress.f
-F admit/admit.f
-F mcast/mcast_count.f
-F cellbuf/cellbuf.f
-F qm/qm.f
-F sched/sched.f
-F deq/deq.f
-F spill/spill.f
-F refill/refill.f
-F dram/dram.f
-F stats/stats.f
sht_top.sv
