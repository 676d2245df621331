+incdir+rtl
-f rtl/ery_lib.f
rtl/ery_pkg.sv
rtl/ery_trivium.sv
rtl/ery_tap.sv
rtl/ery_dap_bridge.sv
rtl/ery_diag_port.sv
dv/top/tb.vlt
dv/top/ery_tb_pkg.sv
dv/top/ery_tb_trivium.sv
dv/unit/diag_port/tb_diag_port.sv
