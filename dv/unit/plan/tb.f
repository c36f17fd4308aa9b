-f rtl/atc_base.f
rtl/atc_free_find_first.sv
rtl/atc_free_find.sv
rtl/atc_free_quarantine.sv
rtl/atc_free_band.sv
rtl/atc_free.sv
rtl/atc_plan.sv
rtl/check/atc_free_chk.sv
rtl/check/atc_free_bind.sv
rtl/check/atc_plan_chk.sv
rtl/check/atc_plan_bind.sv
dv/unit/plan/tb_atc_plan.sv
