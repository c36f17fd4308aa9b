rtl/atc_pkg.sv
rtl/interfaces/atc_trie_if.sv
rtl/interfaces/atc_usage_if.sv
-f dv/formal/atc_formal_ram_unit.f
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
