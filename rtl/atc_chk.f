rtl/check/atc_arb_chk.sv
rtl/check/atc_arb_bind.sv
rtl/check/atc_lkp_chk.sv
rtl/check/atc_lkp_bind.sv
rtl/check/atc_free_chk.sv
rtl/check/atc_free_bind.sv
rtl/check/atc_plan_chk.sv
rtl/check/atc_plan_bind.sv
rtl/check/atc_shadow_chk.sv
rtl/check/atc_shadow_bind.sv
rtl/check/atc_check_chk.sv
rtl/check/atc_check_bind.sv
rtl/check/atc_shuf_chk.sv
rtl/check/atc_shuf_order_chk.sv
rtl/check/atc_shuf_swap_chk.sv
rtl/check/atc_shuf_bind.sv
rtl/check/atc_csr_chk.sv
rtl/check/atc_csr_bind.sv
rtl/check/atc_cmdq_chk.sv
rtl/check/atc_cmdq_bind.sv
rtl/check/atc_trie_chk.sv
rtl/check/atc_trie_bind.sv
rtl/check/atc_scrub_chk.sv
rtl/check/atc_scrub_bind.sv
