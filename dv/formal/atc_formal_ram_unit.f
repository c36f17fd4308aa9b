rtl/interfaces/atc_region_if.sv
rtl/interfaces/atc_init_if.sv
rtl/interfaces/atc_walk_if.sv
rtl/interfaces/atc_fault_if.sv
rtl/atc_secded_enc.sv
rtl/atc_secded_dec.sv
rtl/ram/atc_ram_1p.sv
rtl/ram/atc_ram_1p_flops.sv
rtl/ram/atc_ram_1p_macros.sv
rtl/ram/atc_ram_1r1w.sv
rtl/ram/atc_ram_1r1w_flops.sv
rtl/ram/atc_ram_1r1w_macros.sv
dv/formal/atc_sram_cut.sv
rtl/ram/models/RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
dv/formal/atc_formal_start.sv
dv/formal/atc_formal_ctrl.sv
