+incdir+rtl
-f rtl/ery_lib.f
rtl/ery_pkg.sv
rtl/ery_trivium.sv
dv/top/tb.vlt
dv/top/ery_tb_pkg.sv
dv/top/ery_tb_trivium.sv
dv/unit/trivium/tb_trivium.sv
