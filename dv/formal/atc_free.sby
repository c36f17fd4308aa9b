# Free map proofs

[tasks]
quarantine band_cut
quarantine_depth2 band_cut
count band_cut
response band_cut
find band_cut
band_row ram_cut band_find_cut
band_query ram_cut band_find_cut
walk ram_cut
find_first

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
band_row: mode prove
band_row: depth 2
band_query: mode prove
band_query: depth 2
walk: mode prove
walk: depth 6
find_first: mode prove
find_first: depth 1

[engines]
quarantine: smtbmc yices
quarantine_depth2: smtbmc yices
count: smtbmc bitwuzla
response: smtbmc yices
find: smtbmc yices
band_row: smtbmc bitwuzla
band_query: smtbmc yices
walk: smtbmc yices
find_first: smtbmc yices

[script]
quarantine: read_slang -D PROVE_QUARANTINE --top atc_free_formal -f dv/formal/atc_free_formal.f
quarantine_depth2: read_slang -D PROVE_QUARANTINE --top atc_free_formal -G QUEUE_DEPTH=2 -f dv/formal/atc_free_formal.f
count: read_slang -D PROVE_COUNT --top atc_free_formal -f dv/formal/atc_free_formal.f
response: read_slang -D PROVE_RESPONSE --top atc_free_formal -f dv/formal/atc_free_formal.f
find: read_slang -D PROVE_FIND --top atc_free_formal -f dv/formal/atc_free_formal.f
band_row: read_slang -D BAND_RAM -D PROVE_BAND --top atc_free_formal -f dv/formal/atc_free_formal.f
band_query: read_slang -D BAND_RAM -D PROVE_BAND_QUERY --top atc_free_formal -G FLIP_MAX=2 -f dv/formal/atc_free_formal.f
walk: read_slang -D BAND_RAM -D PROVE_WALK --top atc_free_formal -G FLIP_MAX=2 -f dv/formal/atc_free_formal.f
find_first: read_slang --top atc_free_find_first_formal -G WIDTH=256 -f dv/formal/atc_free_find_first_formal.f
cutpoint -blackbox
# Cut the band table engine, so its outputs are free in every cycle
band_cut: cutpoint w:u_dut.band_busy w:u_dut.sweep_done w:u_dut.band_find_* w:u_dut.band_done w:u_dut.band_lo* w:u_dut.band_hi* w:u_dut.band_uncorrectable w:u_dut.band_found w:u_dut.band_priority
# Keep the band table engine and cut its RAM read data, which the harness constrains
ram_cut: cutpoint w:u_dut.u_band.ram_rdata
# Cut the search result that the band engine receives, which the harness constrains to what the
# find run proves
band_find_cut: cutpoint w:u_dut.u_band.find_rsp_found w:u_dut.u_band.find_rsp_slot
# Cut the engine's search of its index, which the harness constrains to what the find_first run
# proves
band_query: cutpoint w:u_dut.u_band.below_found w:u_dut.u_band.below_index w:u_dut.u_band.above_found w:u_dut.u_band.above_index
~find_first: prep -top atc_free_formal
find_first: prep -top atc_free_find_first_formal
[files]
rtl ../../rtl
dv/formal ../formal
