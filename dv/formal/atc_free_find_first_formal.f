rtl/atc_free_find_first.sv
dv/formal/atc_free_find_first_formal.sv
