-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_free_find_first.sv
rtl/atc_free_find.sv
rtl/atc_free_quarantine.sv
rtl/atc_free_band.sv
rtl/atc_free_stray.sv
rtl/atc_free.sv
rtl/check/atc_free_chk.sv
rtl/check/atc_free_bind.sv
dv/unit/free/tb_atc_free_env.sv
dv/unit/free/tb_atc_free.sv
