-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
dv/unit/lib_ecc/tb_lib_ecc.sv
