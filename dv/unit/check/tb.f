-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_shadow_entry.sv
rtl/atc_shadow_handle.sv
rtl/atc_shadow_action.sv
rtl/atc_shadow_report.sv
rtl/atc_shadow_flush.sv
rtl/atc_shadow_walk.sv
rtl/atc_shadow.sv
rtl/atc_check_syntax.sv
rtl/atc_check_state.sv
rtl/atc_check.sv
rtl/check/atc_shadow_chk.sv
rtl/check/atc_shadow_bind.sv
rtl/check/atc_check_chk.sv
rtl/check/atc_check_bind.sv
dv/unit/check/tb_atc_check.sv
