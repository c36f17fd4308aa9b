# SECDED code proofs

[tasks]
data5 prove_task
data12 prove_task
data13 prove_task
data32 prove_task
data34 prove_task
data37 prove_task
data64 prove_task
limits

[options]
prove_task: mode prove
limits: mode cover
limits: depth 1

[engines]
prove_task: abc collapse; muxes; strash; pdr
limits: smtbmc yices

[script]
data5: read_slang --top atc_secded_formal -G DATA_W=5 -f dv/formal/atc_secded_formal.f
data12: read_slang --top atc_secded_formal -G DATA_W=12 -f dv/formal/atc_secded_formal.f
data13: read_slang --top atc_secded_formal -G DATA_W=13 -f dv/formal/atc_secded_formal.f
data32: read_slang --top atc_secded_formal -G DATA_W=32 -f dv/formal/atc_secded_formal.f
data34: read_slang --top atc_secded_formal -G DATA_W=34 -f dv/formal/atc_secded_formal.f
data37: read_slang --top atc_secded_formal -G DATA_W=37 -f dv/formal/atc_secded_formal.f
data64: read_slang --top atc_secded_formal -G DATA_W=64 -f dv/formal/atc_secded_formal.f
limits: read_slang -D COVER_LIMITS --top atc_secded_formal -G DATA_W=37 -f dv/formal/atc_secded_formal.f
prep -top atc_secded_formal

[files]
rtl ../../rtl
dv/formal ../formal
