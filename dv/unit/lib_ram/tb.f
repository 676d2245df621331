-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
dv/unit/lib_ram/lib_ram_sp_check.sv
dv/unit/lib_ram/lib_ram_1r1w_check.sv
dv/unit/lib_ram/tb_lib_ram.sv
