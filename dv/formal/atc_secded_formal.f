rtl/atc_pkg.sv
rtl/atc_secded_enc.sv
rtl/atc_secded_dec.sv
dv/formal/atc_secded_formal.sv
