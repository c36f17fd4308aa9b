+incdir+dv/tb
-f rtl/atc_top.f
-f rtl/ram/atc_ram_models.f
-f rtl/atc_chk.f
dv/tb/atc_tcam_model.sv
dv/tb/atc_tb_ram_access.sv
dv/tb/atc_tb_top.sv
dv/tb/atc_tb_cover.sv
dv/tb/atc_tb_cover_bind.sv
dv/tb/atc_tb_swap_timing.sv
dv/tb/atc_tb_swap_timing_bind.sv
