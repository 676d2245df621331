+incdir+rtl
-f rtl/ery_lib.f
rtl/ery_pkg.sv
rtl/ery_out_readback.sv
rtl/ery_out_events.sv
rtl/ery_out_pulse.sv
rtl/ery_out_ctrl.sv
dv/unit/out_ctrl/tb_out_ctrl.sv
