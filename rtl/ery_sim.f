-f rtl/ery_top.f
-f rtl/ery_sram_models.f
