-F ../../../rtl/common/common.f
-F ../../../rtl/mcast/mcast.f
tb_mcast.sv
