rtl/atc_pkg.sv
rtl/interfaces/atc_plan_if.sv
rtl/interfaces/atc_cpl_if.sv
rtl/interfaces/atc_exec_if.sv
rtl/interfaces/atc_region_if.sv
rtl/interfaces/atc_dev_if.sv
rtl/interfaces/atc_shadow_if.sv
rtl/interfaces/atc_action_if.sv
rtl/interfaces/atc_trie_if.sv
rtl/interfaces/atc_free_if.sv
rtl/interfaces/atc_held_if.sv
rtl/interfaces/atc_override_if.sv
rtl/interfaces/atc_repair_if.sv
rtl/interfaces/atc_swap_if.sv
rtl/interfaces/atc_fault_if.sv
rtl/atc_shuf_cmd.sv
rtl/atc_shuf_ops.sv
rtl/atc_shuf_commit.sv
rtl/atc_shuf_move.sv
rtl/atc_shuf_flush.sv
rtl/atc_shuf_repair.sv
rtl/atc_shuf_report.sv
rtl/atc_shuf_route.sv
rtl/atc_shuf_swap.sv
rtl/atc_shuf.sv
dv/formal/atc_formal_start.sv
dv/formal/atc_shuf_formal.sv
