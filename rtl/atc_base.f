rtl/atc_pkg.sv
rtl/interfaces/atc_region_if.sv
rtl/interfaces/atc_init_if.sv
rtl/interfaces/atc_fault_if.sv
rtl/interfaces/atc_ring_if.sv
rtl/interfaces/atc_desc_if.sv
rtl/interfaces/atc_cmd_if.sv
rtl/interfaces/atc_plan_if.sv
rtl/interfaces/atc_exec_if.sv
rtl/interfaces/atc_cpl_if.sv
rtl/interfaces/atc_dev_if.sv
rtl/interfaces/atc_search_if.sv
rtl/interfaces/atc_action_if.sv
rtl/interfaces/atc_shadow_if.sv
rtl/interfaces/atc_trie_if.sv
rtl/interfaces/atc_free_if.sv
rtl/interfaces/atc_override_if.sv
rtl/interfaces/atc_usage_if.sv
rtl/interfaces/atc_walk_if.sv
rtl/interfaces/atc_repair_if.sv
rtl/interfaces/atc_swap_if.sv
rtl/interfaces/atc_held_if.sv
rtl/interfaces/atc_sweep_hold_if.sv
rtl/ram/atc_ram_1p_flops.sv
rtl/ram/atc_ram_1p_macros.sv
rtl/ram/atc_ram_1p.sv
rtl/ram/atc_ram_1r1w_flops.sv
rtl/ram/atc_ram_1r1w_macros.sv
rtl/ram/atc_ram_1r1w.sv
rtl/atc_secded_enc.sv
rtl/atc_secded_dec.sv
