+incdir+dv/tb
-f rtl/atc_top.f
-f rtl/ram/atc_ram_models.f
-f rtl/atc_chk.f
dv/tb/atc_tcam_model.sv
dv/gate/atc_xstart_tb.sv
