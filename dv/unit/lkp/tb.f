-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_lkp.sv
rtl/check/atc_lkp_chk.sv
rtl/check/atc_lkp_bind.sv
dv/unit/lkp/tb_atc_lkp.sv
