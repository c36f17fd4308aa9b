-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_shadow_entry.sv
rtl/atc_shadow_handle.sv
rtl/atc_shadow_action.sv
rtl/atc_shadow_report.sv
rtl/atc_shadow_flush.sv
rtl/atc_shadow_walk.sv
rtl/atc_shadow.sv
rtl/check/atc_shadow_chk.sv
rtl/check/atc_shadow_bind.sv
dv/unit/shadow/tb_atc_shadow_walk.sv
dv/unit/shadow/tb_atc_shadow.sv
