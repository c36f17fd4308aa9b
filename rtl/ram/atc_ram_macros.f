rtl/ram/models/atc_sram_model.sv
rtl/ram/models/RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
