+incdir+rtl
+incdir+dv/unit/common
-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
rtl/ery_pkg.sv
rtl/ery_safety_rx.sv
rtl/ery_safety_tx.sv
rtl/ery_safety_state.sv
dv/unit/safety/tb_safety.sv
