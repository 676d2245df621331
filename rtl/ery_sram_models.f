rtl/lib/sram/ery_sram_1p_model.sv
rtl/lib/sram/ery_sram_2p_model.sv
rtl/lib/sram/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x48_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x8_c3_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x8_c3_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv
