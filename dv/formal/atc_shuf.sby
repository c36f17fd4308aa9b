# Update engine proofs

[tasks]
bmc
cover
move_bmc
move_cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 20
move_bmc: mode bmc
move_bmc: depth 32
move_cover: mode cover
move_cover: depth 32

[engines]
bmc: abc bmc3
move_bmc: abc bmc3
cover: smtbmc yices
move_cover: smtbmc yices

[script]
bmc: read_slang --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
cover: read_slang -D COVER --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_bmc: read_slang -D MOVE_ENV --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
move_cover: read_slang -D MOVE_ENV -D COVER --top atc_shuf_formal -G KEY_WIDTH=4 -f dv/formal/atc_shuf_formal.f
# Inputs of the engine that the harness does not drive are free in every cycle
hierarchy -top atc_shuf_formal
setundef -undriven -anyseq
prep -top atc_shuf_formal

[files]
rtl ../../rtl
dv/formal ../formal
