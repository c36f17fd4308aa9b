-f rtl/atc_base.f
rtl/atc_arb_expect.sv
rtl/atc_arb_sweep.sv
rtl/atc_arb.sv
rtl/atc_lkp.sv
rtl/atc_csr_ctrl.sv
rtl/atc_csr_region.sv
rtl/atc_csr_fault.sv
rtl/atc_csr.sv
rtl/atc_cmdq_addr.sv
rtl/atc_cmdq_fetch.sv
rtl/atc_cmdq_cpl.sv
rtl/atc_cmdq.sv
rtl/atc_check_syntax.sv
rtl/atc_check_state.sv
rtl/atc_check.sv
rtl/atc_shadow_entry.sv
rtl/atc_shadow_handle.sv
rtl/atc_shadow_action.sv
rtl/atc_shadow_report.sv
rtl/atc_shadow_flush.sv
rtl/atc_shadow_walk.sv
rtl/atc_shadow.sv
rtl/atc_trie_compare.sv
rtl/atc_trie_nodes.sv
rtl/atc_trie_engine.sv
rtl/atc_trie_maxima.sv
rtl/atc_trie_update.sv
rtl/atc_trie_path.sv
rtl/atc_trie_free.sv
rtl/atc_trie_ecc.sv
rtl/atc_trie.sv
rtl/atc_free_find_first.sv
rtl/atc_free_find.sv
rtl/atc_free_quarantine.sv
rtl/atc_free_band.sv
rtl/atc_free_stray.sv
rtl/atc_free.sv
rtl/atc_plan_target.sv
rtl/atc_plan_list.sv
rtl/atc_plan_find.sv
rtl/atc_plan_window.sv
rtl/atc_plan.sv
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
rtl/atc_scrub_note.sv
rtl/atc_scrub_compare.sv
rtl/atc_scrub_report.sv
rtl/atc_scrub_walk.sv
rtl/atc_scrub.sv
rtl/atc_top.sv
