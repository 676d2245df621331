+incdir+rtl
rtl/lib/ery_ecc_pkg.sv
rtl/ery_pkg.sv
rtl/lib/sram/ery_sram_1p_model.sv
rtl/lib/sram/RM_IHPSG13_1P_256x48_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x8_c3_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x8_c3_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
rtl/lib/ery_sram_1p_tile.sv
rtl/lib/ery_sram_1p_block.sv
rtl/lib/ery_ram_sp_array.sv
rtl/lib/ery_ram_sp.sv
rtl/ery_image_store.sv
dv/unit/image_store/tb_image_store.sv
