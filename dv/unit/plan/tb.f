-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_plan_target.sv
rtl/atc_plan_list.sv
rtl/atc_plan_find.sv
rtl/atc_plan_window.sv
rtl/atc_plan.sv
rtl/check/atc_plan_chk.sv
rtl/check/atc_plan_bind.sv
dv/unit/plan/tb_atc_plan.sv
