-f rtl/atc_base.f
rtl/atc_trie_compare.sv
rtl/atc_trie_nodes.sv
rtl/atc_trie_engine.sv
rtl/atc_trie.sv
rtl/check/atc_trie_chk.sv
rtl/check/atc_trie_bind.sv
dv/unit/trie/tb_atc_trie.sv
