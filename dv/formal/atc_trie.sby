# Trie node ECC walk proofs

[tasks]
walk

[options]
walk: mode prove
walk: depth 6

[engines]
walk: smtbmc yices

[script]
walk: read_slang --top atc_trie_formal -f dv/formal/atc_trie_formal.f
cutpoint -blackbox
# Cut the decoded node as the walk sees it, which the harness constrains
cutpoint w:u_dut.u_ecc.read_data w:u_dut.u_ecc.read_corrected w:u_dut.u_ecc.read_uncorrectable
prep -top atc_trie_formal

[files]
rtl ../../rtl
dv/formal ../formal
