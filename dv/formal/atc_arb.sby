# Bus arbiter proofs

[tasks]
order
progress
progress_period4

[options]
order: mode prove
order: depth 8
progress: mode prove
progress_period4: mode prove

[engines]
order: smtbmc yices
progress: abc pdr
progress_period4: abc pdr

[script]
order: read_slang -D PROVE_ORDER --top atc_arb_formal -f dv/formal/atc_arb_formal.f
progress: read_slang -D PROVE_PROGRESS --top atc_arb_formal -f dv/formal/atc_arb_formal.f
progress_period4: read_slang -D PROVE_PROGRESS --top atc_arb_formal -G SLOT_PERIOD=4 -f dv/formal/atc_arb_formal.f
prep -top atc_arb_formal

[files]
rtl ../../rtl
dv/formal ../formal
