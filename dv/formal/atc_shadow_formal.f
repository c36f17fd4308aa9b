rtl/atc_pkg.sv
rtl/interfaces/atc_shadow_if.sv
rtl/interfaces/atc_action_if.sv
-f dv/formal/atc_formal_ram_unit.f
rtl/atc_shadow_flush.sv
rtl/atc_shadow_walk.sv
rtl/atc_shadow_entry.sv
rtl/atc_shadow_handle.sv
rtl/atc_shadow_action.sv
rtl/atc_shadow_report.sv
rtl/atc_shadow.sv
dv/formal/atc_shadow_formal.sv
