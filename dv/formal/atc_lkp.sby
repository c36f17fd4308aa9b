# Lookup pairing proofs

[tasks]
pairing
pairing_latency3
pairing_cover
pairing_cover_latency3
pairing_latency12

[options]
pairing: mode prove
pairing: depth 8
pairing_latency3: mode prove
pairing_latency3: depth 9
pairing_cover: mode cover
pairing_cover: depth 24
pairing_cover_latency3: mode cover
pairing_cover_latency3: depth 24
pairing_latency12: mode prove

[engines]
pairing: smtbmc yices
pairing_latency3: smtbmc yices
pairing_cover: smtbmc yices
pairing_cover_latency3: smtbmc yices
pairing_latency12: abc pdr

[script]
pairing: read_slang -D PROVE_PAIRING --top atc_lkp_formal -f dv/formal/atc_lkp_formal.f
pairing_latency3: read_slang -D PROVE_PAIRING --top atc_lkp_formal -G DEVICE_LATENCY_MAX=3 -f dv/formal/atc_lkp_formal.f
pairing_cover: read_slang -D COVER_PAIRING --top atc_lkp_formal -f dv/formal/atc_lkp_formal.f
pairing_cover_latency3: read_slang -D COVER_PAIRING --top atc_lkp_formal -G DEVICE_LATENCY_MAX=3 -f dv/formal/atc_lkp_formal.f
pairing_latency12: read_slang -D PROVE_PAIRING --top atc_lkp_formal -G DEVICE_LATENCY_MAX=12 -f dv/formal/atc_lkp_formal.f
prep -top atc_lkp_formal

[files]
rtl ../../rtl
dv/formal ../formal
