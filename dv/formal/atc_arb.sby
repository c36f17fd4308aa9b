# Bus arbiter proofs

[tasks]
order
order_period16
order_shipped_latency2
order_shipped_latency3
order_shipped_latency4
order_shipped_latency5
order_shipped_latency6
order_shipped_latency7
order_shipped_latency8
order_shipped_latency9
order_shipped_latency10
order_shipped_latency11
order_shipped_latency12
progress
progress_period4
progress_period16
progress_cover
hold_cover

[options]
order: mode prove
order: depth 8
order_period16: mode prove
order_period16: depth 8
order_shipped_latency2: mode prove
order_shipped_latency2: depth 8
order_shipped_latency3: mode prove
order_shipped_latency3: depth 8
order_shipped_latency4: mode prove
order_shipped_latency4: depth 8
order_shipped_latency5: mode prove
order_shipped_latency5: depth 8
order_shipped_latency6: mode prove
order_shipped_latency6: depth 8
order_shipped_latency7: mode prove
order_shipped_latency7: depth 8
order_shipped_latency8: mode prove
order_shipped_latency8: depth 8
order_shipped_latency9: mode prove
order_shipped_latency9: depth 8
order_shipped_latency10: mode prove
order_shipped_latency10: depth 8
order_shipped_latency11: mode prove
order_shipped_latency11: depth 8
order_shipped_latency12: mode prove
order_shipped_latency12: depth 8
progress: mode prove
progress_period4: mode prove
progress_period16: mode prove
progress_cover: mode cover
progress_cover: depth 40
hold_cover: mode cover
hold_cover: depth 110

[engines]
order: smtbmc yices
order_period16: smtbmc yices
order_shipped_latency2: smtbmc yices
order_shipped_latency3: smtbmc yices
order_shipped_latency4: smtbmc yices
order_shipped_latency5: smtbmc yices
order_shipped_latency6: smtbmc yices
order_shipped_latency7: smtbmc yices
order_shipped_latency8: smtbmc yices
order_shipped_latency9: smtbmc yices
order_shipped_latency10: smtbmc yices
order_shipped_latency11: smtbmc yices
order_shipped_latency12: smtbmc yices
progress: abc pdr
progress_period4: abc pdr
progress_period16: abc pdr
progress_cover: smtbmc yices
hold_cover: smtbmc yices

[script]
order: read_slang -D PROVE_ORDER --top atc_arb_formal -f dv/formal/atc_arb_formal.f
order_period16: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_PERIOD=16 -f dv/formal/atc_arb_formal.f
order_shipped_latency2: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=2 -f dv/formal/atc_arb_formal.f
order_shipped_latency3: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=3 -f dv/formal/atc_arb_formal.f
order_shipped_latency4: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=4 -f dv/formal/atc_arb_formal.f
order_shipped_latency5: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=5 -f dv/formal/atc_arb_formal.f
order_shipped_latency6: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=6 -f dv/formal/atc_arb_formal.f
order_shipped_latency7: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=7 -f dv/formal/atc_arb_formal.f
order_shipped_latency8: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=8 -f dv/formal/atc_arb_formal.f
order_shipped_latency9: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=9 -f dv/formal/atc_arb_formal.f
order_shipped_latency10: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=10 -f dv/formal/atc_arb_formal.f
order_shipped_latency11: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=11 -f dv/formal/atc_arb_formal.f
order_shipped_latency12: read_slang -D PROVE_ORDER --top atc_arb_formal -G SLOT_COUNT=4096 -G KEY_WIDTH=140 -G SLOT_PERIOD=16 -G DEVICE_LATENCY_MAX=12 -G DEVICE_LATENCY=12 -f dv/formal/atc_arb_formal.f
progress: read_slang -D PROVE_PROGRESS --top atc_arb_formal -f dv/formal/atc_arb_formal.f
progress_period4: read_slang -D PROVE_PROGRESS --top atc_arb_formal -G SLOT_PERIOD=4 -f dv/formal/atc_arb_formal.f
progress_period16: read_slang -D PROVE_PROGRESS --top atc_arb_formal -G SLOT_PERIOD=16 -f dv/formal/atc_arb_formal.f
progress_cover: read_slang -D COVER_PROGRESS --top atc_arb_formal -f dv/formal/atc_arb_formal.f
hold_cover: read_slang -D COVER_HOLD --top atc_arb_formal -f dv/formal/atc_arb_formal.f
prep -top atc_arb_formal

[files]
rtl ../../rtl
dv/formal ../formal
