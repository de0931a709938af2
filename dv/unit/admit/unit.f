-F ../../../rtl/common/common.f
-F ../../../rtl/admit/admit.f
tb_admit_pkg.sv
tb_admit.sv
