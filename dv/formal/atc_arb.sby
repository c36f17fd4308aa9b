# Bus arbiter proofs

[tasks]
order
order_period16
progress
progress_period4
progress_period16
progress_cover

[options]
order: mode prove
order: depth 8
order_period16: mode prove
order_period16: depth 8
progress: mode prove
progress_period4: mode prove
progress_period16: mode prove
progress_cover: mode cover
progress_cover: depth 40

[engines]
order: smtbmc yices
order_period16: smtbmc yices
progress: abc pdr
progress_period4: abc pdr
progress_period16: abc pdr
progress_cover: smtbmc yices

[script]
order: read_slang -D PROVE_ORDER --top atc_arb_formal -f dv/formal/atc_arb_formal.f
order_period16: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_PERIOD=16 -f dv/formal/atc_arb_formal.f
progress: read_slang -D PROVE_PROGRESS --top atc_arb_formal -f dv/formal/atc_arb_formal.f
progress_period4: read_slang -D PROVE_PROGRESS --top atc_arb_formal -G SLOT_PERIOD=4 -f dv/formal/atc_arb_formal.f
progress_period16: read_slang -D PROVE_PROGRESS --top atc_arb_formal -G SLOT_PERIOD=16 -f dv/formal/atc_arb_formal.f
progress_cover: read_slang -D COVER_PROGRESS --top atc_arb_formal -f dv/formal/atc_arb_formal.f
prep -top atc_arb_formal

[files]
rtl ../../rtl
dv/formal ../formal
