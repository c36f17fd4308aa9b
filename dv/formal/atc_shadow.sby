# Shadow ECC walk proofs

[tasks]
walk

[options]
walk: mode prove
walk: depth 6

[engines]
walk: smtbmc yices

[script]
walk: read_slang --top atc_shadow_formal -f dv/formal/atc_shadow_formal.f
cutpoint -blackbox
# Cut the handle RAM read data and the decoded entry and action rows as the walk sees them,
# which the harness constrains
cutpoint w:u_dut.u_handle.ram_rdata
cutpoint w:u_dut.u_walk.entry_rdata w:u_dut.u_walk.entry_corrected w:u_dut.u_walk.entry_uncorrectable
cutpoint w:u_dut.u_walk.action_rdata w:u_dut.u_walk.action_corrected w:u_dut.u_walk.action_uncorrectable
prep -top atc_shadow_formal

[files]
rtl ../../rtl
dv/formal ../formal
