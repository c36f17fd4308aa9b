-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_trie_compare.sv
rtl/atc_trie_nodes.sv
rtl/atc_trie_maxima.sv
rtl/atc_trie_update.sv
rtl/atc_trie_path.sv
rtl/atc_trie_engine.sv
rtl/atc_trie_free.sv
rtl/atc_trie_ecc.sv
rtl/atc_trie.sv
rtl/check/atc_trie_chk.sv
rtl/check/atc_trie_bind.sv
dv/unit/trie/tb_atc_trie.sv
