rtl/atc_pkg.sv
rtl/interfaces/atc_search_if.sv
rtl/interfaces/atc_dev_if.sv
rtl/interfaces/atc_region_if.sv
rtl/interfaces/atc_init_if.sv
rtl/interfaces/atc_sweep_hold_if.sv
rtl/interfaces/atc_fault_if.sv
rtl/atc_arb_expect.sv
rtl/atc_arb_sweep.sv
rtl/atc_arb.sv
dv/formal/atc_formal_start.sv
dv/formal/atc_arb_formal.sv
