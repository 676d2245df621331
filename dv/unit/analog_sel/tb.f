+incdir+rtl
-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
rtl/ery_pkg.sv
rtl/ery_analog_sel.sv
dv/unit/analog_sel/tb_analog_sel.sv
