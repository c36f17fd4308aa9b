+incdir+dv/tb
rtl/atc_pkg.sv
-f rtl/ram/atc_ram_macros.f
dv/tb/atc_tcam_model.sv
dv/gate/atc_gate_xreset_tb.sv
