-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
dv/unit/lib_crc/tb_lib_crc.sv
