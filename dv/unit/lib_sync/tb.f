-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
dv/unit/lib_sync/tb_lib_sync.sv
