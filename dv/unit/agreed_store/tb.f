+incdir+rtl
-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
rtl/ery_pkg.sv
rtl/ery_agreed_store.sv
dv/unit/agreed_store/tb_agreed_store.sv
