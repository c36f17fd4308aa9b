# Free map proofs

[tasks]
quarantine
quarantine_depth2
count
response
find

[options]
quarantine: mode prove
quarantine: depth 4
quarantine_depth2: mode prove
quarantine_depth2: depth 4
count: mode prove
count: depth 4
response: mode prove
response: depth 8
find: mode prove
find: depth 8

[engines]
quarantine: smtbmc yices
quarantine_depth2: smtbmc yices
count: smtbmc bitwuzla
response: smtbmc yices
find: smtbmc yices

[script]
quarantine: read_slang -D PROVE_QUARANTINE --top atc_free_formal -f dv/formal/atc_free_formal.f
quarantine_depth2: read_slang -D PROVE_QUARANTINE --top atc_free_formal -G QUEUE_DEPTH=2 -f dv/formal/atc_free_formal.f
count: read_slang -D PROVE_COUNT --top atc_free_formal -f dv/formal/atc_free_formal.f
response: read_slang -D PROVE_RESPONSE --top atc_free_formal -f dv/formal/atc_free_formal.f
find: read_slang -D PROVE_FIND --top atc_free_formal -f dv/formal/atc_free_formal.f
# Cut the band table engine, so its outputs are free in every cycle
cutpoint -blackbox
cutpoint w:u_dut.band_busy w:u_dut.sweep_done w:u_dut.band_find_* w:u_dut.band_done w:u_dut.band_lo* w:u_dut.band_hi* w:u_dut.band_uncorrectable w:u_dut.band_found w:u_dut.band_priority
prep -top atc_free_formal

[files]
rtl ../../rtl
dv/formal ../formal
