rtl/interfaces/atc_region_if.sv
rtl/interfaces/atc_init_if.sv
rtl/interfaces/atc_walk_if.sv
rtl/interfaces/atc_fault_if.sv
rtl/atc_secded_enc.sv
rtl/atc_secded_dec.sv
rtl/ram/atc_ram_1p.sv
rtl/ram/atc_ram_1p_flops.sv
rtl/ram/atc_ram_1p_macros.sv
rtl/ram/atc_ram_1r1w.sv
rtl/ram/atc_ram_1r1w_flops.sv
rtl/ram/atc_ram_1r1w_macros.sv
// Read the SRAM array as a black box, so its read data is free in every cycle. Only the band
// table engine reads an SRAM macro, and the proofs cut that engine or its read data.
--blackboxed-module atc_sram_model
-f rtl/ram/atc_ram_macros.f
dv/formal/atc_formal_start.sv
dv/formal/atc_formal_ctrl.sv
