# Update engine proofs

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 25
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang --top atc_shuf_formal -G KEY_WIDTH=8 -f dv/formal/atc_shuf_formal.f
cover: read_slang -D COVER --top atc_shuf_formal -G KEY_WIDTH=8 -f dv/formal/atc_shuf_formal.f
# Inputs of the engine that the harness does not drive are free in every cycle
hierarchy -top atc_shuf_formal
setundef -undriven -anyseq
prep -top atc_shuf_formal

[files]
rtl ../../rtl
dv/formal ../formal
