rtl/atc_pkg.sv
rtl/interfaces/atc_search_if.sv
rtl/interfaces/atc_action_if.sv
rtl/interfaces/atc_held_if.sv
rtl/interfaces/atc_region_if.sv
rtl/interfaces/atc_override_if.sv
rtl/interfaces/atc_init_if.sv
rtl/interfaces/atc_fault_if.sv
rtl/atc_lkp.sv
dv/formal/atc_formal_start.sv
dv/formal/atc_lkp_formal.sv
