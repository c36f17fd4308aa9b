rtl/atc_pkg.sv
rtl/interfaces/atc_free_if.sv
rtl/interfaces/atc_usage_if.sv
rtl/interfaces/atc_held_if.sv
rtl/interfaces/atc_sweep_hold_if.sv
-f dv/formal/atc_formal_ram_unit.f
rtl/atc_free_find_first.sv
rtl/atc_free_find.sv
rtl/atc_free_quarantine.sv
rtl/atc_free_band.sv
rtl/atc_free_stray.sv
rtl/atc_free.sv
dv/formal/atc_free_formal.sv
