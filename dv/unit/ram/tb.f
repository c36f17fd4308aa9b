-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
dv/unit/ram/tb_atc_ram_1p_check.sv
dv/unit/ram/tb_atc_ram_1r1w_check.sv
dv/unit/ram/tb_atc_ram.sv
