# Update engine proofs

[tasks]
bmc
cover
move_cover
move_cover_long
move_cover_longest
move_prove
move_prove_latency2
move_prove_flush
move_prove_repair
move_prove_wide_quarantine
move_prove_wide_source
move_prove_wide_writes
move_prove_wide_close
move_prove_wide_quarantine_latency2
move_prove_wide_source_latency2
move_prove_wide_writes_latency2
move_prove_wide_close_latency2
move_bmc_wide_head_last
move_bmc_wide_rollback
move_cover_wide_close
move_cover_wide_close_deep
move_cover_wide
move_prove_wide_flush
move_prove_wide_repair
move_cover_wide_flush
move_cover_wide_repair
move_prove_wide_help_latency2
move_prove_flush_hold
move_prove_repair_hold
move_cover_flush_hold
move_cover_repair_hold
prove

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 20
move_cover: mode cover
move_cover: depth 40
move_cover_long: mode cover
move_cover_long: depth 36
move_cover_longest: mode cover
move_cover_longest: depth 80
move_prove: mode prove
move_prove_latency2: mode prove
move_prove_flush: mode prove
move_prove_repair: mode prove
move_prove_wide_quarantine: mode prove
move_prove_wide_source: mode prove
move_prove_wide_writes: mode prove
move_prove_wide_close: mode prove
move_prove_wide_quarantine_latency2: mode prove
move_prove_wide_source_latency2: mode prove
move_prove_wide_writes_latency2: mode prove
move_prove_wide_close_latency2: mode prove
move_bmc_wide_head_last: mode bmc
move_bmc_wide_head_last: depth 40
move_bmc_wide_rollback: mode bmc
move_bmc_wide_rollback: depth 40
move_cover_wide_close: mode cover
move_cover_wide_close: depth 30
move_cover_wide_close_deep: mode cover
move_cover_wide_close_deep: depth 40
move_cover_wide: mode cover
move_cover_wide: depth 36
move_prove_wide_flush: mode prove
move_prove_wide_repair: mode prove
move_cover_wide_flush: mode cover
move_cover_wide_flush: depth 30
move_cover_wide_repair: mode cover
move_cover_wide_repair: depth 60
move_prove_wide_help_latency2: mode prove
move_prove_flush_hold: mode prove
move_prove_repair_hold: mode prove
move_cover_flush_hold: mode cover
move_cover_flush_hold: depth 40
move_cover_repair_hold: mode cover
move_cover_repair_hold: depth 50
prove: mode prove

[engines]
bmc: abc bmc3
cover: smtbmc yices
move_cover: smtbmc yices
move_cover_long: smtbmc yices
move_cover_longest: smtbmc yices
move_prove: abc pdr
move_prove_latency2: abc pdr
move_prove_flush: abc pdr
move_prove_repair: abc pdr
move_prove_wide_quarantine: abc pdr
move_prove_wide_source: abc pdr
move_prove_wide_writes: abc pdr
move_prove_wide_close: abc pdr
move_prove_wide_quarantine_latency2: abc pdr
move_prove_wide_source_latency2: abc pdr
move_prove_wide_writes_latency2: abc pdr
move_prove_wide_close_latency2: abc pdr
move_bmc_wide_head_last: smtbmc bitwuzla
move_bmc_wide_rollback: smtbmc bitwuzla
move_cover_wide_close: smtbmc yices
move_cover_wide_close_deep: smtbmc yices
move_cover_wide: smtbmc yices
move_prove_wide_flush: abc pdr
move_prove_wide_repair: abc pdr
move_cover_wide_flush: smtbmc yices
move_cover_wide_repair: smtbmc yices
move_prove_wide_help_latency2: abc pdr
move_prove_flush_hold: abc pdr
move_prove_repair_hold: abc pdr
move_cover_flush_hold: smtbmc yices
move_cover_repair_hold: smtbmc yices
prove: abc pdr

[script]
bmc: read_slang --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
cover: read_slang -D COVER --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
prove: read_slang --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove: read_slang -D MOVE_ENV --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_latency2: read_slang -D MOVE_ENV -D MOVE_LATENCY --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_flush: read_slang -D MOVE_ENV -D MOVE_FLUSH --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_repair: read_slang -D MOVE_ENV -D MOVE_REPAIR --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_quarantine: read_slang -D MOVE_ENV -D MOVE_WIDE -D PROVE_QUARANTINE --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_source: read_slang -D MOVE_ENV -D MOVE_WIDE -D PROVE_SOURCE --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_writes: read_slang -D MOVE_ENV -D MOVE_WIDE -D PROVE_WRITES --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_close: read_slang -D MOVE_ENV -D MOVE_WIDE -D PROVE_CLOSE --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_quarantine_latency2: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_LATENCY -D PROVE_QUARANTINE --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_source_latency2: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_LATENCY -D HELP_DEVICE -D HELP_ASSUME -D PROVE_SOURCE --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_writes_latency2: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_LATENCY -D HELP_DEVICE -D HELP_ASSUME -D PROVE_WRITES --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_close_latency2: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_LATENCY -D PROVE_CLOSE --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_bmc_wide_head_last: read_slang -D MOVE_ENV -D MOVE_WIDE -D PROVE_CLOSE -D CLOSE_HEAD --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_bmc_wide_rollback: read_slang -D MOVE_ENV -D MOVE_WIDE -D PROVE_CLOSE -D CLOSE_ROLLBACK --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_wide_close: read_slang -D MOVE_ENV -D MOVE_WIDE -D COVER -D COVER_CLOSE --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_wide_close_deep: read_slang -D MOVE_ENV -D MOVE_WIDE -D COVER -D COVER_CLOSE -D COVER_CLOSE_DEEP --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_wide: read_slang -D MOVE_ENV -D MOVE_WIDE -D COVER --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_flush: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_FLUSH -D PROVE_UPKEEP --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_repair: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_REPAIR -D PROVE_UPKEEP --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_wide_flush: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_FLUSH -D PROVE_UPKEEP -D COVER_UPKEEP --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_wide_repair: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_REPAIR -D PROVE_UPKEEP -D COVER_UPKEEP --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_wide_help_latency2: read_slang -D MOVE_ENV -D MOVE_WIDE -D MOVE_LATENCY -D HELP_DEVICE -D PROVE_HELPERS --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_flush_hold: read_slang -D MOVE_ENV -D MOVE_FLUSH -D PROVE_HOLD --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_prove_repair_hold: read_slang -D MOVE_ENV -D MOVE_REPAIR -D PROVE_HOLD --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_flush_hold: read_slang -D MOVE_ENV -D MOVE_FLUSH -D PROVE_HOLD -D COVER_HOLD --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_repair_hold: read_slang -D MOVE_ENV -D MOVE_REPAIR -D PROVE_HOLD -D COVER_HOLD --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover: read_slang -D MOVE_ENV -D COVER --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_long: read_slang -D MOVE_ENV -D COVER -D COVER_LONG --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover_longest: read_slang -D MOVE_ENV -D COVER -D COVER_LONG -D COVER_LONGEST --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
# Inputs of the engine that the harness does not drive are free in every cycle
hierarchy -top atc_shuf_formal
setundef -undriven -anyseq
prep -top atc_shuf_formal

[files]
rtl ../../rtl
dv/formal ../formal
