rtl/atc_pkg.sv
rtl/interfaces/atc_trie_if.sv
rtl/interfaces/atc_usage_if.sv
rtl/interfaces/atc_region_if.sv
rtl/interfaces/atc_init_if.sv
rtl/interfaces/atc_walk_if.sv
rtl/interfaces/atc_fault_if.sv
rtl/atc_secded_enc.sv
rtl/atc_secded_dec.sv
rtl/ram/atc_ram_1p.sv
rtl/ram/atc_ram_1p_flops.sv
rtl/ram/atc_ram_1p_macros.sv
dv/formal/atc_sram_cut.sv
rtl/ram/models/RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/ram/models/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
rtl/atc_trie_maxima.sv
rtl/atc_trie_compare.sv
rtl/atc_trie_path.sv
rtl/atc_trie_update.sv
rtl/atc_trie_engine.sv
rtl/atc_trie_free.sv
rtl/atc_trie_ecc.sv
rtl/atc_trie_nodes.sv
rtl/atc_trie.sv
dv/formal/atc_trie_formal.sv
